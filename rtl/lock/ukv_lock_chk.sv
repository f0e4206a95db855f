// Lock unit checks

module ukv_lock_chk
  import ukv_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      cmd_valid,
    input lock_op_e                                  cmd_op,
    input logic                                      owner_found,
    input logic      [NUM_LOCK_SLOTS-1:0]            slot_cmd_valid,
    input logic      [NUM_LOCK_SLOTS-1:0]            slot_cmd_ready,
    input logic      [NUM_LOCK_SLOTS-1:0]            slot_held,
    input logic                                      queue_push,
    input logic      [ $clog2(NUM_CTX):0]            queue_count,
    input logic      [NUM_LOCK_SLOTS-1:0]            slot_owned,
    input logic      [NUM_LOCK_SLOTS-1:0][CTX_W-1:0] slot_owner,
    input logic      [NUM_LOCK_SLOTS-1:0][LINE_ADDR_W-1:0] slot_line_addr,
    input logic      [NUM_LOCK_SLOTS-1:0][TABLE_W-1:0] slot_table,
    input logic      [NUM_LOCK_SLOTS-1:0]            slot_wr_done,
    input logic                                      wr_done_valid,
    input logic                                      tx_valid,
    input logic                                      tx_ready,
    input tlp_hdr_t                                  tx_hdr,
    input logic      [        DATA_W-1:0]            tx_data,
    input logic                                      cpl_valid,
    input logic                                      cpl_sop,
    input logic                                      cpl_eop,
    input logic                                      evt_valid,
    input lock_evt_t                                 evt
);

  // Find two slots owned by one context
  logic owner_twice;

  always_comb begin
    owner_twice = 1'b0;
    for (int first = 0; first < NUM_LOCK_SLOTS; first++) begin
      for (int second = first + 1; second < NUM_LOCK_SLOTS; second++) begin
        if (slot_owned[first] && slot_owned[second] && slot_owner[first] == slot_owner[second]) begin
          owner_twice = 1'b1;
        end
      end
    end
  end

  a_one_slot_per_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) !owner_twice);

  // Find two slots that hold or wait for one object; a slot kept after a restart holds none
  logic [NUM_LOCK_SLOTS-1:0] holding;
  logic object_twice;

  assign holding = slot_owned & ~(slot_cmd_ready & ~slot_held);

  always_comb begin
    object_twice = 1'b0;
    for (int first = 0; first < NUM_LOCK_SLOTS; first++) begin
      for (int second = first + 1; second < NUM_LOCK_SLOTS; second++) begin
        if (holding[first] && holding[second] && slot_line_addr[first] == slot_line_addr[second] &&
            slot_table[first] == slot_table[second]) begin
          object_twice = 1'b1;
        end
      end
    end
  end

  a_one_slot_per_object :
  assert property (@(posedge clk) disable iff (!rst_n) !object_twice);

  // A command reaches at most one slot
  a_cmd_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_cmd_valid));

  // Only a first acquire may arrive for a context without a slot
  a_cmd_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !owner_found |-> cmd_op == LK_ACQUIRE);

  // A command reaches its slot only while the slot waits for one
  a_slot_cmd_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_cmd_valid & ~slot_cmd_ready) == '0);

  // A retry reaches only a slot that holds its lock
  a_retry_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_op == LK_RETRY |-> (slot_cmd_valid & slot_held) != '0);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_count < ($clog2(
      NUM_CTX
  ) + 1)'(NUM_CTX));

  // Transmit handshake holds the TLP until it is taken
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_hdr
  ) && $stable(
      tx_data
  ));

  a_tx_cas :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid |-> tx_hdr.ttype == TLP_CAS && tx_hdr.tag[TAG_W-1-:2] == TAG_LOCK &&
      tx_hdr.len_dw == 10'd2 && tx_hdr.addr[LINE_SHIFT-1:0] == '0);

  // A CAS completion is one beat
  a_cpl_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl_sop |-> cpl_eop);

  // A write done belongs to exactly one waiting slot
  a_wr_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> $onehot(slot_wr_done));

  a_evt_known :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> !$isunknown(evt));

endmodule

bind ukv_lock ukv_lock_chk u_lock_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_valid     (cmd_valid_q),
    .cmd_op        (cmd_q.op),
    .owner_found   (owner_found),
    .slot_cmd_valid(slot_cmd_valid),
    .slot_cmd_ready(slot_cmd_ready),
    .slot_held     (slot_held),
    .queue_push    (queue_push),
    .queue_count   (queue_count),
    .slot_owned    (slot_owned),
    .slot_owner    (slot_owner),
    .slot_line_addr(slot_cas_line_addr),
    .slot_table    (slot_table),
    .slot_wr_done  (slot_wr_done),
    .wr_done_valid (wrcmd.done_valid),
    .tx_valid      (txreq.valid),
    .tx_ready      (txreq.ready),
    .tx_hdr        (txreq.hdr),
    .tx_data       (txreq.data),
    .cpl_valid     (cpl.valid),
    .cpl_sop       (cpl.sop),
    .cpl_eop       (cpl.eop),
    .evt_valid     (lock.evt_valid),
    .evt           (lock.evt)
);
