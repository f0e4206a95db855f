// Write engine checks

module ukv_wr_chk
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1,
    parameter bit IDO_EN = 1'b1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                cmd_valid,
    input logic     [$clog2(NUM_LOCK_SLOTS):0] cmdq_count,
    // Checked in builds without PUT only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                rd_req_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                msi_valid,
    input logic                                msi_ready,
    input logic     [                    63:0] msi_addr,
    input logic                                tx_valid,
    input logic                                tx_ready,
    input logic                                tx_sop,
    input logic                                tx_eop,
    input tlp_hdr_t                            tx_hdr,
    input logic     [              DATA_W-1:0] tx_data,
    input logic     [                BE_W-1:0] tx_be,
    input logic                                tx_release,
    input logic                                done_valid,
    input logic                                done_skipped,
    input logic     [             STAMP_W-1:0] stamp,
    input logic     [             STAMP_W-1:0] cur_deadline,
    input logic                                in_check,
    input logic                                in_image,
    input logic                                writes_start,
    input logic                                cur_skip,
    input logic                                cmd_take,
    input logic                                load,
    input logic                                load_release,
    input logic                                load_clear,
    input logic                                load_flags,
    input logic                                cur_with_delete,
    input wr_cmd_t                             cmdq_cmd,
    input logic     [              ADDR_W-1:0] load_addr,
    input logic     [                    31:0] load_data
);

  // Queues never overflow
  a_cmdq_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> cmdq_count < ($clog2(
      NUM_LOCK_SLOTS
  ) + 1)'(NUM_LOCK_SLOTS));

  // Read no image and send no value in builds without PUT
  if (!PUT_EN) begin : g_no_put
    a_no_image_read :
    assert property (@(posedge clk) disable iff (!rst_n) !rd_req_valid);
    a_no_value_write :
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> tx_release || !tx_hdr.ro);
    a_no_skip :
    assert property (@(posedge clk) disable iff (!rst_n) !(done_valid && done_skipped));
  end

  // Set no IDO in builds without it
  if (!IDO_EN) begin : g_no_ido
    a_no_ido :
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> !tx_hdr.ido);
  end

  // Requests hold until taken
  a_msi_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      msi_valid && !msi_ready |=> msi_valid && $stable(
      msi_addr
  ));

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_sop
  ) && $stable(
      tx_eop
  ) && $stable(
      tx_hdr
  ) && $stable(
      tx_data
  ) && $stable(
      tx_be
  ));

  // Beats of one TLP are never interleaved with another
  logic in_tlp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tlp <= 1'b0;
    end else if (tx_valid && tx_ready) begin
      in_tlp <= !tx_eop;
    end
  end

  a_tx_framing :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> tx_sop == !in_tlp);

  // Every beat is a write with data, within 256 bytes, released with RO clear
  a_tx_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_sop |-> tx_hdr.ttype == TLP_MWR && tx_hdr.len_dw != '0 &&
      tx_hdr.len_dw <= 10'd64 && (tx_hdr.addr[7:0] + 9'(4 * tx_hdr.len_dw)) <= 9'd256);

  a_tx_be :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> tx_be != '0);

  a_release_ro :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_release |-> tx_sop && tx_eop && !tx_hdr.ro && tx_hdr.len_dw == 10'd1);

  // The done follows the release into the transmit queue
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(
      tx_valid && tx_ready && tx_release
  ));

  // Start the image only before the deadline and skip it only after, comparing here apart from
  // the engine's own stamp register
  logic past_deadline;

  assign past_deadline = (cur_deadline - stamp) >= (STAMP_W'(1) << (STAMP_W - 1));

  a_image_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) writes_start |-> in_check && !past_deadline);

  a_skip_late :
  assert property (@(posedge clk) disable iff (!rst_n) in_check && !writes_start |-> past_deadline);

  // A command that skipped its image sends no value write
  a_skip_no_image :
  assert property (@(posedge clk) disable iff (!rst_n) in_image |-> !cur_skip);

  // Follow each command from its take to its release beat
  logic released;
  logic cleared;

  always_ff @(posedge clk) begin
    if (!rst_n || cmd_take) begin
      released <= 1'b0;
      cleared  <= 1'b0;
    end else begin
      if (load_release) begin
        released <= 1'b1;
      end
      if (load_clear) begin
        cleared <= 1'b1;
      end
    end
  end

  // Send the DELETE writes only for a DELETE command, the flags after the slot clear, and both
  // ahead of its release
  a_delete_writes_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_clear || load_flags |-> cur_with_delete && !released && !cur_skip);

  a_flags_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) load_flags |-> cleared);

  a_delete_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_release && cur_with_delete && !cur_skip |-> cleared);

  // Keep a copy of each command as the queue gave it
  /* verilator lint_off UNUSEDSIGNAL */
  wr_cmd_t taken;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      taken <= cmdq_cmd;
    end
  end

  // Address the slot clear, the flags write and the release to the command taken, so that no write
  // of one command goes out under the lock of another
  a_clear_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_clear |-> load_addr == ADDR_W'({taken.bucket_line, taken.slot, 3'b000}));

  a_flags_object :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_flags |-> load_addr[ADDR_W-1:LINE_SHIFT] == (ADDR_W - LINE_SHIFT)'(taken.line_addr));

  a_release_object :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_release |-> load_addr == ADDR_W'({taken.line_addr, LINE_SHIFT'(0)}) &&
      load_data == taken.release_version);

  // Keep the form of the DELETE writes while they are offered
  logic tx_clear;
  logic tx_flags;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_clear <= 1'b0;
      tx_flags <= 1'b0;
    end else if (load) begin
      tx_clear <= load_clear;
      tx_flags <= load_flags;
    end else if (tx_valid && tx_ready) begin
      tx_clear <= 1'b0;
      tx_flags <= 1'b0;
    end
  end

  // Slot clear: 8 zero bytes aligned to 8, RO set
  a_clear_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_clear |-> tx_sop && tx_eop && tx_hdr.ro && tx_hdr.len_dw == 10'd2 &&
      tx_hdr.addr[2:0] == 3'd0 && tx_hdr.first_be == 4'hF && tx_hdr.last_be == 4'hF &&
      tx_be == (BE_W'(8'hFF) << tx_hdr.addr[5:0]) && tx_data == '0);

  // Flags write: the byte at object offset 5 alone, data 0x02, RO set
  a_flags_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_flags |-> tx_sop && tx_eop && tx_hdr.ro && tx_hdr.len_dw == 10'd1 &&
      tx_hdr.addr[5:0] == 6'd4 && tx_hdr.first_be == 4'b0010 && tx_hdr.last_be == 4'h0 &&
      tx_be == (BE_W'(1) << 5) && tx_data == (DATA_W'(8'h02) << 40));

  // Send no DELETE write in builds without PUT
  if (!PUT_EN) begin : g_no_delete
    a_no_delete_write :
    assert property (@(posedge clk) disable iff (!rst_n) !load_clear && !load_flags);
  end

  // Carry the DELETE mark of a release along with its beat to the done
  logic tx_delete_release;
  logic done_delete;

  always_ff @(posedge clk) begin
    if (load) begin
      tx_delete_release <= load_release && cur_with_delete;
    end
    done_delete <= tx_delete_release;
  end

  c_image_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && done_skipped);

  c_delete_writes :
  cover property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_ready && tx_flags);

  c_delete_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && done_skipped && done_delete);

endmodule

bind ukv_wr ukv_wr_chk #(
    .PUT_EN(PUT_EN),
    .IDO_EN(IDO_EN)
) u_wr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_valid      (wrcmd.cmd_valid),
    .cmdq_count     (cmdq_count),
    .rd_req_valid   (image_rd.req_valid),
    .msi_valid      (msi.valid),
    .msi_ready      (msi.ready),
    .msi_addr       (msi.addr),
    .tx_valid       (txreq.valid),
    .tx_ready       (txreq.ready),
    .tx_sop         (txreq.sop),
    .tx_eop         (txreq.eop),
    .tx_hdr         (txreq.hdr),
    .tx_data        (txreq.data),
    .tx_be          (txreq.be),
    .tx_release     (tx_release_q),
    .done_valid     (wrcmd.done_valid),
    .done_skipped   (wrcmd.done_skipped),
    .stamp          (wrcmd.stamp),
    .cur_deadline   (cur.deadline),
    .in_check       (phase == PH_CHECK),
    .in_image       (phase == PH_IMAGE),
    .writes_start   (writes_start),
    .cur_skip       (cur_skip),
    .cmd_take       (cmd_take),
    .load           (load),
    .load_release   (load && next_release),
    .load_clear     (load && phase == PH_CLEAR),
    .load_flags     (load && phase == PH_FLAGS),
    .cur_with_delete(cur_delete),
    .cmdq_cmd       (cmdq_cmd),
    .load_addr      (next_hdr.addr),
    .load_data      (next_data[31:0])
);
