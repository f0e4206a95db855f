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
    input logic                                image_start,
    input logic                                cur_skip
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
  assert property (@(posedge clk) disable iff (!rst_n) image_start |-> in_check && !past_deadline);

  a_skip_late :
  assert property (@(posedge clk) disable iff (!rst_n) in_check && !image_start |-> past_deadline);

  // A command that skipped its image sends no value write
  a_skip_no_image :
  assert property (@(posedge clk) disable iff (!rst_n) in_image |-> !cur_skip);

  c_image_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && done_skipped);

endmodule

bind ukv_wr ukv_wr_chk #(
    .PUT_EN(PUT_EN),
    .IDO_EN(IDO_EN)
) u_wr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd_valid   (wrcmd.cmd_valid),
    .cmdq_count  (cmdq_count),
    .rd_req_valid(image_rd.req_valid),
    .msi_valid   (msi.valid),
    .msi_ready   (msi.ready),
    .msi_addr    (msi.addr),
    .tx_valid    (txreq.valid),
    .tx_ready    (txreq.ready),
    .tx_sop      (txreq.sop),
    .tx_eop      (txreq.eop),
    .tx_hdr      (txreq.hdr),
    .tx_data     (txreq.data),
    .tx_be       (txreq.be),
    .tx_release  (tx_release_q),
    .done_valid  (wrcmd.done_valid),
    .done_skipped(wrcmd.done_skipped),
    .stamp       (wrcmd.stamp),
    .cur_deadline(cur.deadline),
    .in_check    (phase == PH_CHECK),
    .in_image    (phase == PH_IMAGE),
    .image_start (image_start),
    .cur_skip    (cur_skip)
);
