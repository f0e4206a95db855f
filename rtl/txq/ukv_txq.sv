// PCIe transmit queue

module ukv_txq
  import ukv_pkg::*;
#(
    parameter bit IDO_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Writers
    ukv_txreq_if.dst rd_req,
    ukv_txreq_if.dst lock_req,
    ukv_txreq_if.dst wr_req,
    ukv_txreq_if.dst cpl_req,

    // Lock CAS cancels and discard notices
    ukv_discard_if.txq discard,

    // PCIe transmit stream
    output logic              pcie_tx_valid,
    input  logic              pcie_tx_ready,
    output logic              pcie_tx_sop,
    output logic              pcie_tx_eop,
    output logic [       2:0] pcie_tx_type,
    output logic [      63:0] pcie_tx_addr,
    output logic [       9:0] pcie_tx_len,
    output logic [       3:0] pcie_tx_first_be,
    output logic [       3:0] pcie_tx_last_be,
    output logic [       9:0] pcie_tx_tag,
    output logic [      15:0] pcie_tx_req_id,
    output logic [      15:0] pcie_tx_cpl_id,
    output logic              pcie_tx_ro,
    output logic              pcie_tx_ido,
    output logic [       2:0] pcie_tx_cpl_status,
    output logic [      11:0] pcie_tx_byte_count,
    output logic [       6:0] pcie_tx_lower_addr,
    output logic [DATA_W-1:0] pcie_tx_data,
    output logic [  BE_W-1:0] pcie_tx_be,

    // Transmit credits released by the link core
    input logic [CRED_H_W-1:0] pcie_tx_cred_ph,
    input logic [CRED_D_W-1:0] pcie_tx_cred_pd,
    input logic [CRED_H_W-1:0] pcie_tx_cred_nph,
    input logic [CRED_D_W-1:0] pcie_tx_cred_npd,
    input logic [CRED_H_W-1:0] pcie_tx_cred_cplh,
    input logic [CRED_D_W-1:0] pcie_tx_cred_cpld
);

  localparam int unsigned ENTRIES = TXQ_ENTRIES;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned SLOT_W = $clog2(TXQ_POSTED);
  localparam int unsigned HCNT_W = CRED_H_W + 4;
  localparam int unsigned DCNT_W = CRED_D_W + 4;
  localparam int unsigned DNEED_W = 9;
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned LANE_W = 4;

  // Flattened writer ports
  logic     [        3:0]               in_valid;
  logic     [        3:0]               in_ready;
  logic     [        3:0]               in_sop;
  logic     [        3:0]               in_eop;
  tlp_hdr_t [        3:0]               in_hdr;
  logic     [        3:0][  DATA_W-1:0] in_data;
  logic     [        3:0][    BE_W-1:0] in_be;

  // Ingress to scheduler and sequencer
  logic                                 commit_valid;
  logic     [  IDX_W-1:0]               commit_idx;
  tlp_hdr_t                             commit_hdr;
  logic     [       15:0]               commit_ord_id;
  logic     [DNEED_W-1:0]               commit_dneed;
  logic     [ BEAT_W-1:0]               commit_beats;
  logic     [ LANE_W-1:0]               commit_lane;
  logic     [       63:0]               commit_word;
  logic     [        7:0]               commit_word_be;
  logic     [        2:0]               commit_word_idx;
  logic     [ENTRIES-1:0]               busy;

  // Posted payload
  logic                                 pbuf_we;
  logic     [ SLOT_W-1:0]               pbuf_wslot;
  logic     [ BEAT_W-1:0]               pbuf_wbeat;
  logic     [ DATA_W-1:0]               pbuf_wdata;
  logic     [   BE_W-1:0]               pbuf_wbe;
  logic                                 pbuf_re;
  logic     [ SLOT_W-1:0]               pbuf_rslot;
  logic     [        1:0]               pbuf_rbeat;
  logic     [ DATA_W-1:0]               pbuf_rdata;
  logic     [   BE_W-1:0]               pbuf_rbe;

  // Scheduler and sequencer
  logic     [        2:0][CRED_H_W-1:0] inc_h;
  logic     [        2:0][CRED_D_W-1:0] inc_d;
  logic                                 seq_ready;
  logic                                 pick_valid;
  logic                                 pick_discard;
  logic                                 pick_send;
  logic     [  IDX_W-1:0]               pick_idx;
  logic     [ENTRIES-1:0]               entry_cancel;
  logic                                 drop_valid;
  logic     [  IDX_W-1:0]               drop_idx;
  logic     [ENTRIES-1:0]               waiting;
  logic                                 picked_valid;
  logic     [  IDX_W-1:0]               picked_idx;
  logic     [        2:0][  HCNT_W-1:0] count_h;
  logic     [        2:0][  DCNT_W-1:0] count_d;
  logic     [        2:0][  HCNT_W-1:0] take_h;
  logic     [        2:0][  DCNT_W-1:0] take_d;
  logic     [        2:0][CRED_H_W-1:0] inc_h_q;
  logic     [        2:0][CRED_D_W-1:0] inc_d_q;
  logic                                 release_valid;
  logic     [  IDX_W-1:0]               release_idx;
  tlp_hdr_t                             out_hdr;

  // Reset the unit from a registered copy of rst_n, so that the port drives only the gates that
  // hold the readies and pcie_tx_valid low. The ingress and the credit increments are reset
  // while rst_n and its copy are both low, because a writer may be taken and the link core may
  // release credits in the first cycle after reset.
  logic                                 unit_rst_n;
  logic                                 early_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  assign early_rst_n = rst_n || unit_rst_n;

  // Flatten the writer ports
  assign in_valid = {cpl_req.valid, wr_req.valid, lock_req.valid, rd_req.valid};
  assign in_sop = {cpl_req.sop, wr_req.sop, lock_req.sop, rd_req.sop};
  assign in_eop = {cpl_req.eop, wr_req.eop, lock_req.eop, rd_req.eop};
  assign in_hdr = {cpl_req.hdr, wr_req.hdr, lock_req.hdr, rd_req.hdr};
  assign in_data = {cpl_req.data, wr_req.data, lock_req.data, rd_req.data};
  assign in_be = {cpl_req.be, wr_req.be, lock_req.be, rd_req.be};
  assign rd_req.ready = in_ready[0];
  assign lock_req.ready = in_ready[1];
  assign wr_req.ready = in_ready[2];
  assign cpl_req.ready = in_ready[3];

  assign inc_h = {pcie_tx_cred_cplh, pcie_tx_cred_nph, pcie_tx_cred_ph};
  assign inc_d = {pcie_tx_cred_cpld, pcie_tx_cred_npd, pcie_tx_cred_pd};

  ukv_txq_ingress #(
      .IDO_EN(IDO_EN)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (early_rst_n),
      .port_rst_n     (rst_n),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .wr_eop         (in_eop[2]),
      .in_hdr         (in_hdr),
      .in_data        (in_data),
      .in_be          (in_be),
      .pbuf_we        (pbuf_we),
      .pbuf_slot      (pbuf_wslot),
      .pbuf_beat      (pbuf_wbeat),
      .pbuf_data      (pbuf_wdata),
      .pbuf_be        (pbuf_wbe),
      .release_valid  (release_valid),
      .release_idx    (release_idx),
      .drop_valid     (drop_valid),
      .drop_idx       (drop_idx),
      .commit_valid   (commit_valid),
      .commit_idx     (commit_idx),
      .commit_hdr     (commit_hdr),
      .commit_ord_id  (commit_ord_id),
      .commit_dneed   (commit_dneed),
      .commit_beats   (commit_beats),
      .commit_lane    (commit_lane),
      .commit_word    (commit_word),
      .commit_word_be (commit_word_be),
      .commit_word_idx(commit_word_idx),
      .busy           (busy)
  );

  ukv_txq_pbuf u_pbuf (
      .clk  (clk),
      .we   (pbuf_we),
      .wslot(pbuf_wslot),
      .wbeat(pbuf_wbeat),
      .wdata(pbuf_wdata),
      .wbe  (pbuf_wbe),
      .re   (pbuf_re),
      .rslot(pbuf_rslot),
      .rbeat(pbuf_rbeat),
      .rdata(pbuf_rdata),
      .rbe  (pbuf_rbe)
  );

  ukv_txq_discard u_discard (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .cancel       (discard.cancel),
      .commit_valid (commit_valid),
      .commit_idx   (commit_idx),
      .commit_tag   (commit_hdr.tag),
      .entry_cancel (entry_cancel),
      .drop_valid   (drop_valid),
      .drop_idx     (drop_idx),
      .discard_valid(discard.valid),
      .discard_tag  (discard.tag)
  );

  ukv_txq_sched #(
      .IDO_EN(IDO_EN)
  ) u_sched (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .inc_rst_n    (early_rst_n),
      .commit_valid (commit_valid),
      .commit_idx   (commit_idx),
      .commit_ro    (commit_hdr.ro),
      .commit_ido   (commit_hdr.ido),
      .commit_ord_id(commit_ord_id),
      .commit_dneed (commit_dneed),
      .inc_h        (inc_h),
      .inc_d        (inc_d),
      .entry_cancel (entry_cancel),
      .seq_ready    (seq_ready),
      .pick_valid   (pick_valid),
      .pick_discard (pick_discard),
      .pick_send    (pick_send),
      .pick_idx     (pick_idx),
      .drop_valid   (drop_valid),
      .drop_idx     (drop_idx),
      .waiting      (waiting),
      .picked_valid (picked_valid),
      .picked_idx   (picked_idx),
      .count_h      (count_h),
      .count_d      (count_d),
      .take_h       (take_h),
      .take_d       (take_d),
      .inc_h_q      (inc_h_q),
      .inc_d_q      (inc_d_q)
  );

  ukv_txq_seq u_seq (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .port_rst_n     (rst_n),
      .commit_valid   (commit_valid),
      .commit_idx     (commit_idx),
      .commit_hdr     (commit_hdr),
      .commit_beats   (commit_beats),
      .commit_lane    (commit_lane),
      .commit_word    (commit_word),
      .commit_word_be (commit_word_be),
      .commit_word_idx(commit_word_idx),
      .pick_valid     (pick_send),
      .pick_idx       (pick_idx),
      .seq_ready      (seq_ready),
      .pbuf_re        (pbuf_re),
      .pbuf_slot      (pbuf_rslot),
      .pbuf_beat      (pbuf_rbeat),
      .pbuf_rdata     (pbuf_rdata),
      .pbuf_rbe       (pbuf_rbe),
      .release_valid  (release_valid),
      .release_idx    (release_idx),
      .out_valid      (pcie_tx_valid),
      .out_ready      (pcie_tx_ready),
      .out_sop        (pcie_tx_sop),
      .out_eop        (pcie_tx_eop),
      .out_hdr        (out_hdr),
      .out_data       (pcie_tx_data),
      .out_be         (pcie_tx_be)
  );

  // Spread the header onto the named fields
  assign pcie_tx_type = out_hdr.ttype;
  assign pcie_tx_addr = out_hdr.addr;
  assign pcie_tx_len = out_hdr.len_dw;
  assign pcie_tx_first_be = out_hdr.first_be;
  assign pcie_tx_last_be = out_hdr.last_be;
  assign pcie_tx_tag = out_hdr.tag;
  assign pcie_tx_req_id = out_hdr.req_id;
  assign pcie_tx_cpl_id = out_hdr.cpl_id;
  assign pcie_tx_ro = out_hdr.ro;
  assign pcie_tx_ido = out_hdr.ido;
  assign pcie_tx_cpl_status = out_hdr.cpl_status;
  assign pcie_tx_byte_count = out_hdr.byte_count;
  assign pcie_tx_lower_addr = out_hdr.lower_addr;

endmodule
