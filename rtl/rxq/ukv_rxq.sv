// PCIe receive queue

module ukv_rxq
  import ukv_pkg::*;
#(
    parameter bit IDO_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ukv_cfg_if.unit cfg,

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

    // Receive credits released
    output logic [CRED_H_W-1:0] pcie_rx_cred_ph,
    output logic [CRED_D_W-1:0] pcie_rx_cred_pd,
    output logic [CRED_H_W-1:0] pcie_rx_cred_nph,
    output logic [CRED_D_W-1:0] pcie_rx_cred_npd,

    ukv_cpl_if.src   rd_cpl,
    ukv_cpl_if.src   lock_cpl,
    ukv_mmio_if.src  mmio,
    ukv_txreq_if.src txreq,
    ukv_event_if.src evt
);

  localparam int unsigned ORDER_W = 8;

  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_CPL_RD,
    KIND_CPL_LOCK,
    KIND_CPL_STALE,
    KIND_HOST,
    KIND_OTHER
  } kind_e;

  // Reset the unit from a registered copy of rst_n, so that the port drives only the gates that
  // hold the outputs low. The registers leave reset one cycle after rst_n rises.
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // Take a beat every cycle out of reset
  // Keep ready_q as a second copy of rst_n, apart from unit_rst_n, so that the ready gate and the
  // accept do not wait on the unit's reset tree. Both rise in the second cycle after reset.
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Gate the ready with rst_n, because the reset edge clears ready_q only after the first cycle of
  // reset, and a beat taken in that cycle would be dropped
  assign pcie_rx_ready = rst_n && ready_q;

  // Register the beat
  logic                  in_valid;
  logic                  in_sop;
  logic                  in_eop;
  tlp_hdr_t              in_hdr;
  logic     [DATA_W-1:0] in_data;
  logic     [  BE_W-1:0] in_be;
  logic     [       5:0] in_bar_hit;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= pcie_rx_valid && ready_q;
    end
  end

  always_ff @(posedge clk) begin
    in_sop <= pcie_rx_sop;
    in_eop <= pcie_rx_eop;
    in_hdr <= '{
        ttype: tlp_type_e'(pcie_rx_type),
        addr: pcie_rx_addr,
        len_dw: pcie_rx_len,
        first_be: pcie_rx_first_be,
        last_be: pcie_rx_last_be,
        tag: pcie_rx_tag,
        req_id: pcie_rx_req_id,
        cpl_id: pcie_rx_cpl_id,
        ro: pcie_rx_ro,
        ido: pcie_rx_ido,
        cpl_status: cpl_status_e'(pcie_rx_cpl_status),
        byte_count: pcie_rx_byte_count,
        lower_addr: pcie_rx_lower_addr
    };
    in_data <= pcie_rx_data;
    in_be <= pcie_rx_be;
    in_bar_hit <= pcie_rx_bar_hit;
  end

  // Classify the TLP on its first beat
  kind_e sop_kind;
  kind_e kind_q;
  kind_e beat_kind;

  always_comb begin
    case (in_hdr.ttype)
      TLP_CPL, TLP_CPLD: begin
        if (in_hdr.tag[TAG_W-1-:2] == TAG_LOCK) begin
          sop_kind = KIND_CPL_LOCK;
        end else if (in_hdr.tag[TAG_W-1-:2] == 2'b00) begin
          sop_kind = KIND_CPL_STALE;
        end else begin
          sop_kind = KIND_CPL_RD;
        end
      end
      TLP_MWR, TLP_MRD, TLP_CAS: sop_kind = KIND_HOST;
      default: sop_kind = KIND_OTHER;
    endcase
  end

  assign beat_kind = in_sop ? sop_kind : kind_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      kind_q <= KIND_NONE;
    end else if (in_valid) begin
      kind_q <= in_eop ? KIND_NONE : beat_kind;
    end
  end

  // Host requests
  logic                host_unsupported;
  logic [ ORDER_W-1:0] write_received;
  logic [ ORDER_W-1:0] write_applied;
  logic [CRED_H_W-1:0] release_ph;
  logic [CRED_D_W-1:0] release_pd;
  logic [CRED_H_W-1:0] release_nph;
  logic [CRED_D_W-1:0] release_npd;

  ukv_mmio_if host_mmio (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );
  ukv_txreq_if host_txreq (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  ukv_rxq_host #(
      .IDO_EN(IDO_EN)
  ) u_host (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .req_valid      (in_valid && in_sop && (sop_kind == KIND_HOST)),
      .req_hdr        (in_hdr),
      .req_data       (in_data),
      .req_bar0       (in_bar_hit[0]),
      .req_unsupported(host_unsupported),
      .completer_id   (cfg.cfg.completer_id),
      .mmio           (host_mmio.src),
      .txreq          (host_txreq.src),
      .write_received (write_received),
      .write_applied  (write_applied),
      .release_ph     (release_ph),
      .release_pd     (release_pd),
      .release_nph    (release_nph),
      .release_npd    (release_npd)
  );

  // Gate the register request and the host completion at the unit port
  // u_host takes requests and pops completions on the ungated valids, which keeps rst_n off that
  // logic.
  assign mmio.req_valid      = rst_n && host_mmio.req_valid;
  assign host_mmio.req_ready = mmio.req_ready;
  assign mmio.req_write      = host_mmio.req_write;
  assign mmio.req_addr       = host_mmio.req_addr;
  assign mmio.req_wdata      = host_mmio.req_wdata;
  assign mmio.req_be         = host_mmio.req_be;
  assign host_mmio.rsp_valid = mmio.rsp_valid;
  assign host_mmio.rsp_rdata = mmio.rsp_rdata;

  assign txreq.valid         = rst_n && host_txreq.valid;
  assign host_txreq.ready    = txreq.ready;
  assign txreq.sop           = host_txreq.sop;
  assign txreq.eop           = host_txreq.eop;
  assign txreq.hdr           = host_txreq.hdr;
  assign txreq.data          = host_txreq.data;
  assign txreq.be            = host_txreq.be;

  // Completions to the engine
  ukv_rxq_cpl u_cpl (
      .clk           (clk),
      .rst_n         (unit_rst_n),
      .port_rst_n    (rst_n),
      .beat_valid    (in_valid && (beat_kind == KIND_CPL_RD || beat_kind == KIND_CPL_LOCK)),
      .beat_lock     (beat_kind == KIND_CPL_LOCK),
      .beat_sop      (in_sop),
      .beat_eop      (in_eop),
      .beat_hdr      (in_hdr),
      .beat_data     (in_data),
      .beat_be       (in_be),
      .write_received(write_received),
      .write_applied (write_applied),
      .rd_cpl        (rd_cpl),
      .lock_cpl      (lock_cpl)
  );

  // Announce the buffers once after reset
  logic started_q;
  logic announced_q;
  logic announce;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      started_q   <= 1'b0;
      announced_q <= 1'b0;
    end else begin
      started_q   <= 1'b1;
      announced_q <= announced_q || started_q;
    end
  end

  assign announce = started_q && !announced_q;

  // Release credits
  logic [CRED_H_W-1:0] cred_ph_q;
  logic [CRED_D_W-1:0] cred_pd_q;
  logic [CRED_H_W-1:0] cred_nph_q;
  logic [CRED_D_W-1:0] cred_npd_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      cred_ph_q  <= '0;
      cred_pd_q  <= '0;
      cred_nph_q <= '0;
      cred_npd_q <= '0;
    end else begin
      cred_ph_q  <= release_ph + (announce ? CRED_H_W'(RXQ_POSTED_ENTRIES) : '0);
      cred_pd_q  <= release_pd + (announce ? CRED_D_W'(RXQ_POSTED_DATA_CREDITS) : '0);
      cred_nph_q <= release_nph + (announce ? CRED_H_W'(RXQ_NONPOSTED_ENTRIES) : '0);
      cred_npd_q <= release_npd + (announce ? CRED_D_W'(RXQ_NONPOSTED_ENTRIES) : '0);
    end
  end

  // Hold the releases at zero in reset, because the release registers clear only in the third
  // cycle of reset, and a release registered before that would reach the link core, which
  // announces its credits afresh after reset
  assign pcie_rx_cred_ph  = rst_n ? cred_ph_q : '0;
  assign pcie_rx_cred_pd  = rst_n ? cred_pd_q : '0;
  assign pcie_rx_cred_nph = rst_n ? cred_nph_q : '0;
  assign pcie_rx_cred_npd = rst_n ? cred_npd_q : '0;

  // Report drops and unsupported requests
  logic stale_q;
  logic unsupported_q;
  logic err_valid_q;
  err_t err_q;
  logic unsupported;

  assign unsupported = in_valid && in_sop && (host_unsupported || sop_kind == KIND_OTHER);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      stale_q       <= 1'b0;
      unsupported_q <= 1'b0;
      err_valid_q   <= 1'b0;
    end else begin
      stale_q       <= in_valid && in_sop && (sop_kind == KIND_CPL_STALE);
      unsupported_q <= unsupported;
      err_valid_q   <= unsupported;
    end
  end

  always_ff @(posedge clk) begin
    err_q <= '{
        code: ERR_MMIO,
        addr: in_hdr.addr,
        info: {15'd0, in_hdr.ttype == TLP_MWR, in_bar_hit, in_hdr.len_dw}
    };
  end

  always_comb begin
    evt.stat_inc = '0;
    evt.stat_inc[STAT_CPL_STALE] = stale_q;
    evt.stat_inc[STAT_MMIO_UNSUPP] = unsupported_q;
  end

  assign evt.err_valid = err_valid_q;
  assign evt.err = err_q;
  assign evt.inflight_inc = 1'b0;
  assign evt.inflight_inc_table = '0;
  assign evt.inflight_dec = 1'b0;
  assign evt.inflight_dec_table = '0;

endmodule
