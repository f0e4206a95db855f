// Lock unit checks

module ukv_lock_chk
  import ukv_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              unit_rst_n,
    input logic                                              cmd_valid,
    input lock_op_e                                          cmd_op,
    input logic                                              owner_found,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_cmd_valid,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_cmd_ready,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_held,
    input logic                                              queue_push,
    input logic        [ $clog2(NUM_CTX):0]                  queue_count,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_owned,
    input logic        [NUM_LOCK_SLOTS-1:0][      CTX_W-1:0] slot_owner,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_wr_done,
    input logic                                              wr_done_valid,
    input logic                                              tx_valid,
    input logic                                              tx_ready,
    input tlp_hdr_t                                          tx_hdr,
    input logic        [        DATA_W-1:0]                  tx_data,
    input logic        [              31:0]                  cpl_timeout,
    input logic        [       STAMP_W-1:0]                  stamp,
    input logic        [NUM_LOCK_SLOTS-1:0][    STAMP_W-1:0] slot_deadline,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_overdue,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_cancel,
    input logic                                              tx_reg_valid,
    input logic                                              tx_reg_overdue,
    input logic        [   LOCK_SLOT_W-1:0]                  tx_reg_slot,
    input logic                                              discard_valid,
    input logic        [         TAG_W-1:0]                  discard_tag,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_discard,
    input logic                                              sent_valid,
    input logic        [         TAG_W-1:0]                  sent_tag,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_sent,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_cas_sent,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_cas_accept,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_cas_wait,
    input logic        [NUM_LOCK_SLOTS-1:0][ LOCK_GEN_W-1:0] slot_gen,
    input logic        [NUM_LOCK_SLOTS-1:0][LINE_ADDR_W-1:0] slot_cas_line_addr,
    input logic        [NUM_LOCK_SLOTS-1:0][    TABLE_W-1:0] slot_table,
    input logic                                              cpl_valid,
    input logic                                              cpl_sop,
    input logic                                              cpl_eop,
    input tlp_type_e                                         cpl_type,
    input logic        [               9:0]                  cpl_len,
    input logic        [              11:0]                  cpl_byte_count,
    input logic        [               6:0]                  cpl_lower_addr,
    input cpl_status_e                                       cpl_status,
    input logic                                              cpl_match_valid,
    input logic        [   LOCK_SLOT_W-1:0]                  cpl_slot,
    input logic        [NUM_LOCK_SLOTS-1:0]                  slot_cpl_valid,
    input logic                                              stat_error,
    input logic                                              stat_malformed,
    input logic                                              evt_valid,
    input lock_evt_t                                         evt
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
        if (holding[first] && holding[second] &&
            slot_cas_line_addr[first] == slot_cas_line_addr[second] &&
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

  // Transmit handshake holds the TLP until it is taken, or withdraws it with its slot's cancel bit
  logic [LOCK_SLOT_W-1:0] tx_slot;

  assign tx_slot = tx_hdr.tag[LOCK_SLOT_W-1:0];

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> (tx_valid && $stable(
      tx_hdr
  ) && $stable(
      tx_data
  )) || (!tx_valid && slot_cancel[tx_slot]));

  // The transmit queue never takes a CAS past its slot's deadline
  a_tx_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_ready |-> (slot_deadline[tx_slot] - stamp) < (STAMP_W'(1) << (STAMP_W - 1)));

  // The CAS register follows the overdue flag of its slot
  a_tx_overdue :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_reg_valid |-> tx_reg_overdue == slot_overdue[tx_reg_slot]);

  // Every lock tag discard names a slot waiting on an unsent CAS of that generation
  logic [LOCK_SLOT_W-1:0] discard_slot;

  assign discard_slot = discard_tag[LOCK_SLOT_W-1:0];

  a_discard_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_valid |-> discard_tag[TAG_W-1-:2] == TAG_LOCK && slot_cas_wait[discard_slot] &&
      !slot_cas_sent[discard_slot] && slot_gen[discard_slot] == discard_tag[LOCK_SLOT_W+:LOCK_GEN_W] &&
      slot_discard == (NUM_LOCK_SLOTS'(1) << discard_slot));

  a_tx_cas :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid |-> tx_hdr.ttype == TLP_CAS && tx_hdr.tag[TAG_W-1-:2] == TAG_LOCK &&
      tx_hdr.len_dw == 10'd2 && tx_hdr.addr[LINE_SHIFT-1:0] == '0);

  // A completion of more than one beat is malformed, and only its first beat is read
  a_cpl_long_malformed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_sop && !cpl_eop |-> cpl_len != 10'd1);

  // A write done belongs to exactly one waiting slot
  a_wr_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> $onehot(slot_wr_done));

  a_evt_known :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> !$isunknown(evt));

  // Every lock tag notice names a slot waiting on an unsent CAS of that generation
  logic [LOCK_SLOT_W-1:0] sent_slot;
  logic [ LOCK_GEN_W-1:0] sent_gen;

  assign sent_slot = sent_tag[LOCK_SLOT_W-1:0];
  assign sent_gen  = sent_tag[LOCK_SLOT_W+:LOCK_GEN_W];

  a_sent_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid && sent_tag[TAG_W-1-:2] == TAG_LOCK |->
      slot_cas_wait[sent_slot] && !slot_cas_sent[sent_slot] && slot_gen[sent_slot] == sent_gen &&
      slot_sent == (NUM_LOCK_SLOTS'(1) << sent_slot));

  a_sent_lock_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_sent != '0 |-> sent_valid && sent_tag[TAG_W-1-:2] == TAG_LOCK);

  // Time each CAS from its send notice
  // A slot leaves the CAS wait without a completion or a discard only on a timeout. The timeout
  // value is taken at the notice because the slot loads it then. The model and the kept wait flag
  // follow the unit's registered copy of rst_n, which ends a slot's CAS wait a cycle after rst_n
  // falls.
  for (genvar slot = 0; slot < NUM_LOCK_SLOTS; slot++) begin : g_slot
    logic        sent_seen;
    logic [32:0] since_sent;
    logic [31:0] timeout_at_send;
    logic        cas_wait_q;
    logic        cpl_valid_q;
    logic        discard_q;
    logic        sent_seen_q;
    logic [32:0] since_sent_q;
    logic [31:0] timeout_at_send_q;
    logic        timed_out;

    always_ff @(posedge clk) begin
      if (!unit_rst_n || slot_cas_accept[slot]) begin
        sent_seen  <= 1'b0;
        since_sent <= '0;
      end else if (slot_sent[slot]) begin
        sent_seen       <= 1'b1;
        since_sent      <= '0;
        timeout_at_send <= cpl_timeout;
      end else if (sent_seen && !since_sent[32]) begin
        since_sent <= since_sent + 1'b1;
      end
    end

    // Keep the previous cycle's count in registers of the slot. The simulator gives $past in this
    // loop the value of another slot, which fails a timeout when a later CAS was sent elsewhere.
    always_ff @(posedge clk) begin
      cas_wait_q        <= unit_rst_n && slot_cas_wait[slot];
      cpl_valid_q       <= slot_cpl_valid[slot];
      discard_q         <= slot_discard[slot];
      sent_seen_q       <= sent_seen;
      since_sent_q      <= since_sent;
      timeout_at_send_q <= timeout_at_send;
    end

    assign timed_out = cas_wait_q && !slot_cas_wait[slot] && !cpl_valid_q && !discard_q;

    a_timeout_after_send :
    assert property (@(posedge clk) disable iff (!rst_n)
        timed_out |-> sent_seen_q && since_sent_q >= {1'b0, timeout_at_send_q});

    a_timeout_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_cas_wait[slot] && sent_seen |-> since_sent <= {1'b0, timeout_at_send});
  end

  // Check the completion form at the port, a cycle ahead of the unit
  logic cpl_port_ok;
  logic cpl_port_status_ok;

  assign cpl_port_ok = cpl_type == TLP_CPLD && cpl_len == 10'd1 &&
      cpl_byte_count == 12'd4 && cpl_lower_addr[LINE_SHIFT-1:0] == '0;
  assign cpl_port_status_ok = cpl_status == CPL_SC;

  logic cpl_port_ok_q;
  logic cpl_port_status_ok_q;
  logic cpl_port_high_q;
  logic cpl_good;
  logic cpl_malformed;
  logic cpl_status_error;

  always_ff @(posedge clk) begin
    cpl_port_ok_q        <= cpl_port_ok;
    cpl_port_status_ok_q <= cpl_port_status_ok;
    cpl_port_high_q      <= cpl_lower_addr[LINE_SHIFT];
  end

  assign cpl_good = cpl_match_valid && cpl_port_status_ok_q && cpl_port_ok_q &&
      cpl_port_high_q == slot_cas_line_addr[cpl_slot][0];
  assign cpl_malformed = cpl_match_valid && cpl_port_status_ok_q && !cpl_good;
  assign cpl_status_error = cpl_match_valid && !cpl_port_status_ok_q;

  // Keep the slot and generation of each matched completion
  logic [LOCK_SLOT_W-1:0] cpl_slot_q;
  logic [ LOCK_GEN_W-1:0] cpl_gen_q;

  always_ff @(posedge clk) begin
    cpl_slot_q <= cpl_slot;
    cpl_gen_q  <= slot_gen[cpl_slot];
  end

  // A malformed completion is counted as malformed and ends the CAS as an error status does
  a_cas_malformed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_malformed |=> stat_malformed && !stat_error && !slot_cas_wait[cpl_slot_q] &&
      !slot_held[cpl_slot_q] && slot_gen[cpl_slot_q] == cpl_gen_q + 1'b1);

  a_cas_status_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_status_error |=> stat_error && !stat_malformed &&
      slot_gen[cpl_slot_q] == cpl_gen_q + 1'b1);

  a_cas_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_good |=> !stat_error && !stat_malformed && slot_gen[cpl_slot_q] == cpl_gen_q);

endmodule

bind ukv_lock ukv_lock_chk u_lock_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .unit_rst_n        (unit_rst_n),
    .cmd_valid         (cmd_valid_q),
    .cmd_op            (cmd_q.op),
    .owner_found       (owner_found),
    .slot_cmd_valid    (slot_cmd_valid),
    .slot_cmd_ready    (slot_cmd_ready),
    .slot_held         (slot_held),
    .queue_push        (queue_push),
    .queue_count       (queue_count),
    .slot_owned        (slot_owned),
    .slot_owner        (slot_owner),
    .slot_wr_done      (slot_wr_done),
    .wr_done_valid     (wrcmd.done_valid),
    .tx_valid          (txreq.valid),
    .tx_ready          (txreq.ready),
    .tx_hdr            (txreq.hdr),
    .tx_data           (txreq.data),
    .cpl_timeout       (cfg.cfg.cpl_timeout),
    .stamp             (stamp),
    .slot_deadline     (slot_deadline),
    .slot_overdue      (slot_overdue),
    .slot_cancel       (slot_cancel),
    .tx_reg_valid      (tx_valid_q),
    .tx_reg_overdue    (tx_overdue_q),
    .tx_reg_slot       (tx_slot_q),
    .discard_valid     (discard_valid_q),
    .discard_tag       (discard_tag_q),
    .slot_discard      (slot_discard),
    .sent_valid        (sent_valid_q),
    .sent_tag          (sent_tag_q),
    .slot_sent         (slot_sent),
    .slot_cas_sent     (slot_cas_sent),
    .slot_cas_accept   (slot_cas_accept),
    .slot_cas_wait     (slot_cas_wait),
    .slot_gen          (slot_gen),
    .slot_cas_line_addr(slot_cas_line_addr),
    .slot_table        (slot_table),
    .cpl_valid         (cpl.valid),
    .cpl_sop           (cpl.sop),
    .cpl_eop           (cpl.eop),
    .cpl_type          (cpl.hdr.ttype),
    .cpl_len           (cpl.hdr.len_dw),
    .cpl_byte_count    (cpl.hdr.byte_count),
    .cpl_lower_addr    (cpl.hdr.lower_addr),
    .cpl_status        (cpl.hdr.cpl_status),
    .cpl_match_valid   (cpl_valid_q && cpl_match),
    .cpl_slot          (cpl_slot),
    .slot_cpl_valid    (slot_cpl_valid),
    .stat_error        (evt.stat_inc[STAT_CPL_ERROR]),
    .stat_malformed    (evt.stat_inc[STAT_CPL_MALFORMED]),
    .evt_valid         (lock.evt_valid),
    .evt               (lock.evt)
);
