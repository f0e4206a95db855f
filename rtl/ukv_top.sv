// Updraft-KVS engine top level

module ukv_top
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1,
    parameter bit IDO_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic clk,
    input logic rst_n,

    // MAC receive stream
    input  logic [DATA_W-1:0] mac_rx_tdata,
    input  logic [  BE_W-1:0] mac_rx_tkeep,
    input  logic              mac_rx_tlast,
    input  logic              mac_rx_tuser,
    input  logic              mac_rx_tvalid,
    output logic              mac_rx_tready,

    // MAC transmit stream
    output logic [DATA_W-1:0] mac_tx_tdata,
    output logic [  BE_W-1:0] mac_tx_tkeep,
    output logic              mac_tx_tlast,
    output logic              mac_tx_tvalid,
    input  logic              mac_tx_tready,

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

    // PCIe receive stream
    input  logic              pcie_rx_valid,
    output logic              pcie_rx_ready,
    input  logic              pcie_rx_sop,
    input  logic              pcie_rx_eop,
    input  logic [       2:0] pcie_rx_type,
    input  logic [      63:0] pcie_rx_addr,
    input  logic [       9:0] pcie_rx_len,
    input  logic [       3:0] pcie_rx_first_be,
    input  logic [       3:0] pcie_rx_last_be,
    input  logic [       9:0] pcie_rx_tag,
    input  logic [      15:0] pcie_rx_req_id,
    input  logic [      15:0] pcie_rx_cpl_id,
    input  logic              pcie_rx_ro,
    input  logic              pcie_rx_ido,
    input  logic [       2:0] pcie_rx_cpl_status,
    input  logic [      11:0] pcie_rx_byte_count,
    input  logic [       6:0] pcie_rx_lower_addr,
    input  logic [DATA_W-1:0] pcie_rx_data,
    input  logic [  BE_W-1:0] pcie_rx_be,
    input  logic [       5:0] pcie_rx_bar_hit,

    // Transmit credits released by the link core
    input logic [CRED_H_W-1:0] pcie_tx_cred_ph,
    input logic [CRED_D_W-1:0] pcie_tx_cred_pd,
    input logic [CRED_H_W-1:0] pcie_tx_cred_nph,
    input logic [CRED_D_W-1:0] pcie_tx_cred_npd,
    input logic [CRED_H_W-1:0] pcie_tx_cred_cplh,
    input logic [CRED_D_W-1:0] pcie_tx_cred_cpld,

    // Receive credits released by the engine
    output logic [CRED_H_W-1:0] pcie_rx_cred_ph,
    output logic [CRED_D_W-1:0] pcie_rx_cred_pd,
    output logic [CRED_H_W-1:0] pcie_rx_cred_nph,
    output logic [CRED_D_W-1:0] pcie_rx_cred_npd,

    // Link core configuration
    input logic [15:0] pcie_completer_id
);

  // Key record with the condition of a PUT or DELETE, read by the validator
  localparam int unsigned KEY_RD_W = PUT_EN ? KEY_REC_W + COND_W : KEY_REC_W;

  // Unit-to-unit paths
  ukv_cfg_if cfg_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_admit_if admit_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_bufwr_if stage_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_bufrd_if value_rd_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_bufrd_if image_rd_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_ctxrd_if #(
      .WIDTH(KEY_RD_W)
  ) key_rd_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_ctxrd_if #(
      .WIDTH(REPLY_W)
  ) reply_rd_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_rdcmd_if rdcmd_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_rdval_if rdval_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_verdict_if verdict_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_replay_if replay_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_lock_if lock_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_lockrec_if lockrec_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_wrcmd_if wrcmd_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_msi_if msi_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_txreq_if rd_txreq_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_sent_if sent_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_discard_if discard_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_txreq_if lock_txreq_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_txreq_if wr_txreq_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_txreq_if cpl_txreq_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_cpl_if rd_cpl_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_cpl_if lock_cpl_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_mmio_if mmio_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_resp_if resp_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_event_if rx_evt_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_event_if ctx_evt_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_event_if val_evt_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_event_if lock_evt_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_event_if rd_evt_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_event_if rxq_evt_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_event_if tx_evt_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_event_if cache_evt_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_hint_if hint_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_copy_if copy_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_cacheval_if cacheval_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_bufwr_if copy_wr_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ukv_fill_if fill_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Frame receive and admission
  ukv_rx #(
      .PUT_EN(PUT_EN),
      .TABLES(TABLES)
  ) u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .mac_rx_tdata (mac_rx_tdata),
      .mac_rx_tkeep (mac_rx_tkeep),
      .mac_rx_tlast (mac_rx_tlast),
      .mac_rx_tuser (mac_rx_tuser),
      .mac_rx_tvalid(mac_rx_tvalid),
      .mac_rx_tready(mac_rx_tready),
      .cfg          (cfg_bus.unit),
      .admit        (admit_bus.rx),
      .stage        (stage_bus.src),
      .evt          (rx_evt_bus.src)
  );

  // Context table and sequencer
  ukv_ctx #(
      .PUT_EN(PUT_EN),
      .TABLES(TABLES)
  ) u_ctx (
      .clk     (clk),
      .rst_n   (rst_n),
      .stamp   (lockrec_bus.stamp),
      .cfg     (cfg_bus.unit),
      .admit   (admit_bus.ctx),
      .hint    (hint_bus.ctx),
      .copy    (copy_bus.ctx),
      .key_rd  (key_rd_bus.dst),
      .reply_rd(reply_rd_bus.dst),
      .rdcmd   (rdcmd_bus.src),
      .verdict (verdict_bus.dst),
      .replay  (replay_bus.ctx),
      .lock    (lock_bus.ctx),
      .resp    (resp_bus.ctx),
      .evt     (ctx_evt_bus.src)
  );

  // Seqlock validator
  ukv_val #(
      .PUT_EN(PUT_EN)
  ) u_val (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus.unit),
      .rdval   (rdval_bus.dst),
      .replay  (replay_bus.val),
      .cacheval(cacheval_bus.val),
      .key_rd  (key_rd_bus.src),
      .lockrec (lockrec_bus.val),
      .verdict (verdict_bus.src),
      .evt     (val_evt_bus.src)
  );

  // Lock slots
  ukv_lock #(
      .PUT_EN(PUT_EN),
      .IDO_EN(IDO_EN),
      .TABLES(TABLES)
  ) u_lock (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_bus.unit),
      .lock   (lock_bus.lock),
      .txreq  (lock_txreq_bus.src),
      .sent   (sent_bus.dst),
      .discard(discard_bus.lock),
      .cpl    (lock_cpl_bus.dst),
      .wrcmd  (wrcmd_bus.lock),
      .lockrec(lockrec_bus.lock),
      .evt    (lock_evt_bus.src)
  );

  // Value, release and interrupt writes
  ukv_wr #(
      .PUT_EN(PUT_EN),
      .IDO_EN(IDO_EN),
      .TABLES(TABLES)
  ) u_wr (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus.unit),
      .wrcmd   (wrcmd_bus.wr),
      .msi     (msi_bus.dst),
      .image_rd(image_rd_bus.src),
      .txreq   (wr_txreq_bus.src)
  );

  // Read engine and request data buffer
  ukv_rd #(
      .PUT_EN(PUT_EN),
      .TABLES(TABLES)
  ) u_rd (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus.unit),
      .rdcmd   (rdcmd_bus.dst),
      .txreq   (rd_txreq_bus.src),
      .sent    (sent_bus.dst),
      .cpl     (rd_cpl_bus.dst),
      .rdval   (rdval_bus.src),
      .stage   (stage_bus.dst),
      .copy_wr (copy_wr_bus.dst),
      .value_rd(value_rd_bus.dst),
      .image_rd(image_rd_bus.dst),
      .evt     (rd_evt_bus.src)
  );

  // Report each memory read and CAS as the link core takes it
  assign sent_bus.valid = pcie_tx_valid && pcie_tx_ready && pcie_tx_sop &&
      ((pcie_tx_type == 3'(TLP_MRD)) || (pcie_tx_type == 3'(TLP_CAS)));
  assign sent_bus.tag = pcie_tx_tag;

  // Transmit queue and ordering
  ukv_txq #(
      .IDO_EN(IDO_EN)
  ) u_txq (
      .clk               (clk),
      .rst_n             (rst_n),
      .rd_req            (rd_txreq_bus.dst),
      .lock_req          (lock_txreq_bus.dst),
      .wr_req            (wr_txreq_bus.dst),
      .cpl_req           (cpl_txreq_bus.dst),
      .discard           (discard_bus.txq),
      .pcie_tx_valid     (pcie_tx_valid),
      .pcie_tx_ready     (pcie_tx_ready),
      .pcie_tx_sop       (pcie_tx_sop),
      .pcie_tx_eop       (pcie_tx_eop),
      .pcie_tx_type      (pcie_tx_type),
      .pcie_tx_addr      (pcie_tx_addr),
      .pcie_tx_len       (pcie_tx_len),
      .pcie_tx_first_be  (pcie_tx_first_be),
      .pcie_tx_last_be   (pcie_tx_last_be),
      .pcie_tx_tag       (pcie_tx_tag),
      .pcie_tx_req_id    (pcie_tx_req_id),
      .pcie_tx_cpl_id    (pcie_tx_cpl_id),
      .pcie_tx_ro        (pcie_tx_ro),
      .pcie_tx_ido       (pcie_tx_ido),
      .pcie_tx_cpl_status(pcie_tx_cpl_status),
      .pcie_tx_byte_count(pcie_tx_byte_count),
      .pcie_tx_lower_addr(pcie_tx_lower_addr),
      .pcie_tx_data      (pcie_tx_data),
      .pcie_tx_be        (pcie_tx_be),
      .pcie_tx_cred_ph   (pcie_tx_cred_ph),
      .pcie_tx_cred_pd   (pcie_tx_cred_pd),
      .pcie_tx_cred_nph  (pcie_tx_cred_nph),
      .pcie_tx_cred_npd  (pcie_tx_cred_npd),
      .pcie_tx_cred_cplh (pcie_tx_cred_cplh),
      .pcie_tx_cred_cpld (pcie_tx_cred_cpld)
  );

  // PCIe receive, MMIO and completion routing
  ukv_rxq #(
      .IDO_EN(IDO_EN)
  ) u_rxq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg_bus.unit),
      .pcie_rx_valid     (pcie_rx_valid),
      .pcie_rx_ready     (pcie_rx_ready),
      .pcie_rx_sop       (pcie_rx_sop),
      .pcie_rx_eop       (pcie_rx_eop),
      .pcie_rx_type      (pcie_rx_type),
      .pcie_rx_addr      (pcie_rx_addr),
      .pcie_rx_len       (pcie_rx_len),
      .pcie_rx_first_be  (pcie_rx_first_be),
      .pcie_rx_last_be   (pcie_rx_last_be),
      .pcie_rx_tag       (pcie_rx_tag),
      .pcie_rx_req_id    (pcie_rx_req_id),
      .pcie_rx_cpl_id    (pcie_rx_cpl_id),
      .pcie_rx_ro        (pcie_rx_ro),
      .pcie_rx_ido       (pcie_rx_ido),
      .pcie_rx_cpl_status(pcie_rx_cpl_status),
      .pcie_rx_byte_count(pcie_rx_byte_count),
      .pcie_rx_lower_addr(pcie_rx_lower_addr),
      .pcie_rx_data      (pcie_rx_data),
      .pcie_rx_be        (pcie_rx_be),
      .pcie_rx_bar_hit   (pcie_rx_bar_hit),
      .pcie_rx_cred_ph   (pcie_rx_cred_ph),
      .pcie_rx_cred_pd   (pcie_rx_cred_pd),
      .pcie_rx_cred_nph  (pcie_rx_cred_nph),
      .pcie_rx_cred_npd  (pcie_rx_cred_npd),
      .rd_cpl            (rd_cpl_bus.src),
      .lock_cpl          (lock_cpl_bus.src),
      .mmio              (mmio_bus.src),
      .txreq             (cpl_txreq_bus.src),
      .evt               (rxq_evt_bus.src)
  );

  // Response frames
  ukv_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_bus.unit),
      .resp         (resp_bus.tx),
      .reply_rd     (reply_rd_bus.src),
      .value_rd     (value_rd_bus.src),
      .fill         (fill_bus.tx),
      .mac_tx_tdata (mac_tx_tdata),
      .mac_tx_tkeep (mac_tx_tkeep),
      .mac_tx_tlast (mac_tx_tlast),
      .mac_tx_tvalid(mac_tx_tvalid),
      .mac_tx_tready(mac_tx_tready),
      .evt          (tx_evt_bus.src)
  );

  // Hot-object cache
  ukv_cache #(
      .TABLES(TABLES)
  ) u_cache (
      .clk   (clk),
      .rst_n (rst_n),
      .stamp (lockrec_bus.stamp),
      .cfg   (cfg_bus.unit),
      .admit (admit_bus.mon),
      .hint  (hint_bus.cache),
      .copy  (copy_bus.cache),
      .region(copy_wr_bus.src),
      .val   (cacheval_bus.cache),
      .fill  (fill_bus.cache),
      .evt   (cache_evt_bus.src)
  );

  // Registers, statistics and error log
  ukv_csr #(
      .PUT_EN(PUT_EN),
      .IDO_EN(IDO_EN),
      .TABLES(TABLES)
  ) u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .pcie_completer_id(pcie_completer_id),
      .mmio             (mmio_bus.dst),
      .cfg              (cfg_bus.csr),
      .msi              (msi_bus.src),
      .rx_evt           (rx_evt_bus.csr),
      .ctx_evt          (ctx_evt_bus.csr),
      .val_evt          (val_evt_bus.csr),
      .lock_evt         (lock_evt_bus.csr),
      .rd_evt           (rd_evt_bus.csr),
      .rxq_evt          (rxq_evt_bus.csr),
      .tx_evt           (tx_evt_bus.csr),
      .cache_evt        (cache_evt_bus.csr)
  );

endmodule
