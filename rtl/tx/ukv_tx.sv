// Response frames

module ukv_tx
  import ukv_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
           ukv_cfg_if.unit               cfg,
           ukv_resp_if.tx                resp,
           ukv_ctxrd_if.src              reply_rd,
           ukv_bufrd_if.src              value_rd,
           ukv_fill_if.tx                fill,
    output logic            [DATA_W-1:0] mac_tx_tdata,
    output logic            [  BE_W-1:0] mac_tx_tkeep,
    output logic                         mac_tx_tlast,
    output logic                         mac_tx_tvalid,
    input  logic                         mac_tx_tready,
           ukv_event_if.src              evt
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned RING_LINES = 64;
  localparam int unsigned RING_W = $clog2(RING_LINES);
  localparam int unsigned DESC_W = $bits(resp_t) - $bits(fill_t) + REPLY_W;

  // Reset the unit from a registered copy of rst_n, so that the port drives only the gates that
  // hold the outputs low. The registers leave reset one cycle after the port.
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  logic              desc_valid;
  logic [DESC_W-1:0] desc;
  logic              desc_pop;
  logic              sum_valid;
  logic [      31:0] sum;
  logic              sum_pop;
  logic              ring_free;
  logic              ring_we;
  logic [RING_W-1:0] ring_waddr;
  logic [DATA_W-1:0] ring_wdata;
  logic              ring_re;
  logic [RING_W-1:0] ring_raddr;
  logic [DATA_W-1:0] ring_rdata;
  logic              done_valid;

  ukv_fill_if fetch_fill (
      .clk  (clk),
      .rst_n(unit_rst_n)
  );

  // Fetch reply fields and value lines
  ukv_tx_fetch #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .RING_LINES (RING_LINES)
  ) u_fetch (
      .clk       (clk),
      .rst_n     (unit_rst_n),
      .port_rst_n(rst_n),
      .resp_valid(resp.valid),
      .resp_in   (resp.resp),
      .desc_pop  (desc_pop),
      .desc_valid(desc_valid),
      .desc      (desc),
      .sum_pop   (sum_pop),
      .sum_valid (sum_valid),
      .sum       (sum),
      .ring_free (ring_free),
      .ring_we   (ring_we),
      .ring_waddr(ring_waddr),
      .ring_wdata(ring_wdata),
      .reply_rd  (reply_rd),
      .value_rd  (value_rd),
      .fill      (fetch_fill)
  );

  // Hold the fill lines low in reset, because a line read before reset can return in it
  assign fill.valid = rst_n && fetch_fill.valid;
  assign fill.first = fetch_fill.first;
  assign fill.last  = fetch_fill.last;
  assign fill.line  = fetch_fill.line;
  assign fill.data  = fetch_fill.data;
  assign fill.fill  = fetch_fill.fill;

  // Hold value lines until their frame is sent
  ukv_ram_1r1w #(
      .DEPTH(RING_LINES),
      .WIDTH(DATA_W)
  ) u_ring (
      .clk  (clk),
      .we   (ring_we),
      .waddr(ring_waddr),
      .wdata(ring_wdata),
      .re   (ring_re),
      .raddr(ring_raddr),
      .rdata(ring_rdata)
  );

  // Build and send the frames
  ukv_tx_frame #(
      .RING_LINES(RING_LINES)
  ) u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .unit_rst_n   (unit_rst_n),
      .engine_mac   (cfg.cfg.mac),
      .engine_ip    (cfg.cfg.ip),
      .engine_port  (cfg.cfg.udp_port),
      .desc_valid   (desc_valid),
      .desc         (desc),
      .desc_pop     (desc_pop),
      .sum_valid    (sum_valid),
      .sum          (sum),
      .sum_pop      (sum_pop),
      .ring_free    (ring_free),
      .ring_re      (ring_re),
      .ring_raddr   (ring_raddr),
      .ring_rdata   (ring_rdata),
      .mac_tx_tdata (mac_tx_tdata),
      .mac_tx_tkeep (mac_tx_tkeep),
      .mac_tx_tlast (mac_tx_tlast),
      .mac_tx_tvalid(mac_tx_tvalid),
      .mac_tx_tready(mac_tx_tready),
      .done_valid   (done_valid),
      .done_ctx     (resp.done_ctx)
  );

  // Hold the release low in reset
  assign resp.done_valid = rst_n && done_valid;

  // Count each frame once its last beat has left
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      evt.stat_inc <= '0;
    end else begin
      evt.stat_inc <= '0;
      evt.stat_inc[STAT_TX_FRAMES] <= mac_tx_tvalid && mac_tx_tready && mac_tx_tlast;
    end
  end

  assign evt.err_valid = 1'b0;
  assign evt.err = '0;
  assign evt.inflight_inc = 1'b0;
  assign evt.inflight_inc_table = '0;
  assign evt.inflight_dec = 1'b0;
  assign evt.inflight_dec_table = '0;

endmodule
