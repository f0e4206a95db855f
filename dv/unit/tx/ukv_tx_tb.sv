// Response unit testbench wrapper

module ukv_tx_tb
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Engine addresses
    input logic [47:0] engine_mac,
    input logic [31:0] engine_ip,
    input logic [15:0] engine_port,

    // Responses from the context unit
    input logic                     resp_valid,
    input logic [        CTX_W-1:0] resp_ctx,
    input logic [              2:0] resp_status,
    input logic [  VALUE_LEN_W-1:0] resp_value_len,
    input logic [    VERSION_W-1:0] resp_version,
    input logic [$bits(fill_t)-1:0] resp_fill,

    // Reply fields and object lines, written by the test and read back as the context unit and
    // the request data buffer do
    input logic                  reply_we,
    input logic [     CTX_W-1:0] reply_ctx,
    input logic [   REPLY_W-1:0] reply_data,
    input logic                  line_we,
    input logic [     CTX_W-1:0] line_ctx,
    input logic [LINE_IDX_W-1:0] line_index,
    input logic [    DATA_W-1:0] line_data,
    input logic                  value_ready,

    // MAC transmit stream and releases
    output logic [DATA_W-1:0] mac_tx_tdata,
    output logic [  BE_W-1:0] mac_tx_tkeep,
    output logic              mac_tx_tlast,
    output logic              mac_tx_tvalid,
    input  logic              mac_tx_tready,
    output logic              done_valid,
    output logic [ CTX_W-1:0] done_ctx,
    output logic              stat_tx_frames,

    // Lines offered to the cache
    output logic                        fill_valid,
    output logic                        fill_first,
    output logic                        fill_last,
    output logic [CACHE_LINE_IDX_W-1:0] fill_line,
    output logic [          DATA_W-1:0] fill_data,
    output logic [   $bits(fill_t)-1:0] fill_fill
);

  // Hold the clock until the bench drives reset, so that random initial values never meet a
  // rising edge
  logic reset_seen = 1'b0;
  logic core_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign core_clk = clk & (reset_seen | !rst_n);

  ukv_cfg_if cfg_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_resp_if resp_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_ctxrd_if #(
      .WIDTH(REPLY_W)
  ) reply_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_bufrd_if value_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_fill_if fill_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_event_if evt_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );

  // Build the settings
  always_comb begin
    cfg_bus.cfg          = '0;
    cfg_bus.cfg.mac      = engine_mac;
    cfg_bus.cfg.ip       = engine_ip;
    cfg_bus.cfg.udp_port = engine_port;
  end

  // Drive the responses
  always_comb begin
    resp_bus.valid          = resp_valid;
    resp_bus.resp           = '0;
    resp_bus.resp.ctx       = resp_ctx;
    resp_bus.resp.status    = status_e'(resp_status);
    resp_bus.resp.value_len = resp_value_len;
    resp_bus.resp.version   = resp_version;
    resp_bus.resp.fill      = fill_t'(resp_fill);
  end

  assign done_valid = resp_bus.done_valid;
  assign done_ctx   = resp_bus.done_ctx;

  // Answer reply reads one cycle later, as the reply RAM does
  logic [REPLY_W-1:0] reply_mem[NUM_CTX];

  always_ff @(posedge core_clk) begin
    if (reply_we) begin
      reply_mem[reply_ctx] <= reply_data;
    end
    reply_bus.rsp_data <= reply_mem[reply_bus.req_ctx];
  end

  always_ff @(posedge core_clk) begin
    if (!rst_n) begin
      reply_bus.rsp_valid <= 1'b0;
    end else begin
      reply_bus.rsp_valid <= reply_bus.req_valid;
    end
  end

  // Answer value line reads one cycle later
  localparam int unsigned LINES = 1 << LINE_IDX_W;

  logic [DATA_W-1:0] line_mem[NUM_CTX * LINES];

  always_ff @(posedge core_clk) begin
    if (line_we) begin
      line_mem[{line_ctx, line_index}] <= line_data;
    end
    value_bus.rsp_data <= line_mem[{value_bus.req_ctx, value_bus.req_line}];
  end

  always_ff @(posedge core_clk) begin
    if (!rst_n) begin
      value_bus.rsp_valid <= 1'b0;
    end else begin
      value_bus.rsp_valid <= value_bus.req_valid && value_bus.req_ready;
    end
  end

  assign value_bus.req_ready = value_ready;
  assign fill_valid = fill_bus.valid;
  assign fill_first = fill_bus.first;
  assign fill_last = fill_bus.last;
  assign fill_line = fill_bus.line;
  assign fill_data = fill_bus.data;
  assign fill_fill = fill_bus.fill;
  assign stat_tx_frames = evt_bus.stat_inc[STAT_TX_FRAMES];

  ukv_tx u_tx (
      .clk          (core_clk),
      .rst_n        (rst_n),
      .cfg          (cfg_bus.unit),
      .resp         (resp_bus.tx),
      .reply_rd     (reply_bus.src),
      .value_rd     (value_bus.src),
      .fill         (fill_bus.tx),
      .mac_tx_tdata (mac_tx_tdata),
      .mac_tx_tkeep (mac_tx_tkeep),
      .mac_tx_tlast (mac_tx_tlast),
      .mac_tx_tvalid(mac_tx_tvalid),
      .mac_tx_tready(mac_tx_tready),
      .evt          (evt_bus.src)
  );

endmodule
