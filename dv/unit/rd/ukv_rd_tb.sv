// Read engine testbench wrapper

module ukv_rd_tb
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [31:0] cpl_timeout,
    input logic [7:0] quarantine_max,

    // Commands
    input logic                         rdcmd_valid,
    input logic [            CTX_W-1:0] rdcmd_ctx,
    input logic [                  1:0] rdcmd_kind,
    input logic [          TABLE_W-1:0] rdcmd_table,
    input logic [           ADDR_W-1:0] rdcmd_addr,
    input logic [      OBJ_LINES_W-1:0] rdcmd_lines,
    input logic [$bits(val_meta_t)-1:0] rdcmd_meta,

    // Read requests
    output logic            txreq_valid,
    input  logic            txreq_ready,
    output logic            txreq_sop,
    output logic            txreq_eop,
    output logic [     2:0] txreq_type,
    output logic [    63:0] txreq_addr,
    output logic [     9:0] txreq_len,
    output logic [     3:0] txreq_first_be,
    output logic [     3:0] txreq_last_be,
    output logic [     9:0] txreq_tag,
    output logic [    15:0] txreq_req_id,
    output logic            txreq_ro,
    output logic            txreq_ido,
    output logic [BE_W-1:0] txreq_be,

    // Requests taken by the link core
    input logic       sent_valid,
    input logic [9:0] sent_tag,

    // Completions
    input logic              cpl_valid,
    input logic              cpl_sop,
    input logic              cpl_eop,
    input logic [       2:0] cpl_type,
    input logic [       9:0] cpl_tag,
    input logic [       2:0] cpl_status,
    input logic [      11:0] cpl_byte_count,
    input logic [       6:0] cpl_lower_addr,
    input logic [       9:0] cpl_len,
    input logic [DATA_W-1:0] cpl_data,
    input logic [  BE_W-1:0] cpl_be,

    // Validator channel
    output logic                         rdval_valid,
    output logic [            CTX_W-1:0] rdval_ctx,
    output logic [                  1:0] rdval_kind,
    output logic [$bits(val_meta_t)-1:0] rdval_meta,
    output logic                         rdval_line_valid,
    output logic                         rdval_done,
    output logic [                  2:0] rdval_status,
    output logic [           DATA_W-1:0] rdval_data,

    // Staging writes
    input  logic                  stage_valid,
    output logic                  stage_ready,
    input  logic [     CTX_W-1:0] stage_ctx,
    input  logic [LINE_IDX_W-1:0] stage_line,
    input  logic [    DATA_W-1:0] stage_data,

    // Cache copy writes
    input  logic                  copy_valid,
    output logic                  copy_ready,
    input  logic [     CTX_W-1:0] copy_ctx,
    input  logic [LINE_IDX_W-1:0] copy_line,
    input  logic [    DATA_W-1:0] copy_data,

    // Buffer reads
    input  logic                  value_req_valid,
    output logic                  value_req_ready,
    input  logic [     CTX_W-1:0] value_req_ctx,
    input  logic [LINE_IDX_W-1:0] value_req_line,
    output logic                  value_rsp_valid,
    output logic [    DATA_W-1:0] value_rsp_data,
    input  logic                  image_req_valid,
    output logic                  image_req_ready,
    input  logic [     CTX_W-1:0] image_req_ctx,
    input  logic [LINE_IDX_W-1:0] image_req_line,
    output logic                  image_rsp_valid,
    output logic [    DATA_W-1:0] image_rsp_data,

    // Events
    output logic        stat_timeout,
    output logic        stat_error,
    output logic        stat_stale,
    output logic        stat_malformed,
    output logic        stat_refused,
    output logic        stat_other,
    output logic        err_valid,
    output logic [ 3:0] err_code,
    output logic [63:0] err_addr,
    output logic [31:0] err_info
);

  // Hold the clock until the bench drives reset. The bench raises the clock at
  // time zero, and with random initial values that can be a rising edge while
  // rst_n still holds a random value, which would fire the checker on random
  // state.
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
  ukv_rdcmd_if rdcmd_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_txreq_if txreq_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_sent_if sent_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_cpl_if cpl_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_rdval_if rdval_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_bufwr_if stage_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_bufwr_if copy_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_bufrd_if value_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_bufrd_if image_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_event_if evt_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );

  // Give table t requester ID 0x0100 + t and IDO on odd tables
  always_comb begin
    cfg_bus.cfg                = '0;
    cfg_bus.cfg.cpl_timeout    = cpl_timeout;
    cfg_bus.cfg.quarantine_max = quarantine_max;
    for (int index = 0; index < NUM_TABLES; index++) begin
      cfg_bus.cfg.tables[index].req_id     = 16'h0100 + 16'(index);
      cfg_bus.cfg.tables[index].ido_enable = index[0];
      cfg_bus.cfg.tables[index].enable     = 1'b1;
    end
  end

  always_comb begin
    rdcmd_bus.valid        = rdcmd_valid;
    rdcmd_bus.cmd          = '0;
    rdcmd_bus.cmd.ctx      = rdcmd_ctx;
    rdcmd_bus.cmd.kind     = rd_kind_e'(rdcmd_kind);
    rdcmd_bus.cmd.table_id = rdcmd_table;
    rdcmd_bus.cmd.addr     = rdcmd_addr;
    rdcmd_bus.cmd.lines    = rdcmd_lines;
    rdcmd_bus.cmd.meta     = val_meta_t'(rdcmd_meta);
  end

  assign txreq_valid     = txreq_bus.valid;
  assign txreq_bus.ready = txreq_ready;
  assign txreq_sop       = txreq_bus.sop;
  assign txreq_eop       = txreq_bus.eop;
  assign txreq_type      = txreq_bus.hdr.ttype;
  assign txreq_addr      = txreq_bus.hdr.addr;
  assign txreq_len       = txreq_bus.hdr.len_dw;
  assign txreq_first_be  = txreq_bus.hdr.first_be;
  assign txreq_last_be   = txreq_bus.hdr.last_be;
  assign txreq_tag       = txreq_bus.hdr.tag;
  assign txreq_req_id    = txreq_bus.hdr.req_id;
  assign txreq_ro        = txreq_bus.hdr.ro;
  assign txreq_ido       = txreq_bus.hdr.ido;
  assign txreq_be        = txreq_bus.be;

  assign sent_bus.valid  = sent_valid;
  assign sent_bus.tag    = sent_tag;

  always_comb begin
    cpl_bus.valid          = cpl_valid;
    cpl_bus.sop            = cpl_sop;
    cpl_bus.eop            = cpl_eop;
    cpl_bus.hdr            = '0;
    cpl_bus.hdr.ttype      = tlp_type_e'(cpl_type);
    cpl_bus.hdr.tag        = cpl_tag;
    cpl_bus.hdr.cpl_status = cpl_status_e'(cpl_status);
    cpl_bus.hdr.byte_count = cpl_byte_count;
    cpl_bus.hdr.lower_addr = cpl_lower_addr;
    cpl_bus.hdr.len_dw     = cpl_len;
    cpl_bus.data           = cpl_data;
    cpl_bus.be             = cpl_be;
  end

  assign rdval_valid         = rdval_bus.valid;
  assign rdval_ctx           = rdval_bus.msg.ctx;
  assign rdval_kind          = rdval_bus.msg.kind;
  assign rdval_meta          = rdval_bus.msg.meta;
  assign rdval_line_valid    = rdval_bus.msg.line_valid;
  assign rdval_done          = rdval_bus.msg.done;
  assign rdval_status        = rdval_bus.msg.status;
  assign rdval_data          = rdval_bus.msg.data;

  assign stage_bus.valid     = stage_valid;
  assign stage_ready         = stage_bus.ready;
  assign stage_bus.ctx       = stage_ctx;
  assign stage_bus.line      = stage_line;
  assign stage_bus.data      = stage_data;

  assign copy_bus.valid      = copy_valid;
  assign copy_ready          = copy_bus.ready;
  assign copy_bus.ctx        = copy_ctx;
  assign copy_bus.line       = copy_line;
  assign copy_bus.data       = copy_data;

  assign value_bus.req_valid = value_req_valid;
  assign value_req_ready     = value_bus.req_ready;
  assign value_bus.req_ctx   = value_req_ctx;
  assign value_bus.req_line  = value_req_line;
  assign value_rsp_valid     = value_bus.rsp_valid;
  assign value_rsp_data      = value_bus.rsp_data;
  assign image_bus.req_valid = image_req_valid;
  assign image_req_ready     = image_bus.req_ready;
  assign image_bus.req_ctx   = image_req_ctx;
  assign image_bus.req_line  = image_req_line;
  assign image_rsp_valid     = image_bus.rsp_valid;
  assign image_rsp_data      = image_bus.rsp_data;

  // Flag any counter outside the read engine's five
  always_comb begin
    logic [NUM_STATS-1:0] others;
    others = evt_bus.stat_inc;
    others[STAT_CPL_TIMEOUT] = 1'b0;
    others[STAT_CPL_ERROR] = 1'b0;
    others[STAT_CPL_STALE] = 1'b0;
    others[STAT_CPL_MALFORMED] = 1'b0;
    others[STAT_READ_REFUSED] = 1'b0;
    stat_other = |others || evt_bus.inflight_inc || evt_bus.inflight_dec ||
        (evt_bus.inflight_inc_table != '0) || (evt_bus.inflight_dec_table != '0);
  end

  assign stat_timeout   = evt_bus.stat_inc[STAT_CPL_TIMEOUT];
  assign stat_error     = evt_bus.stat_inc[STAT_CPL_ERROR];
  assign stat_stale     = evt_bus.stat_inc[STAT_CPL_STALE];
  assign stat_malformed = evt_bus.stat_inc[STAT_CPL_MALFORMED];
  assign stat_refused   = evt_bus.stat_inc[STAT_READ_REFUSED];
  assign err_valid      = evt_bus.err_valid;
  assign err_code       = evt_bus.err.code;
  assign err_addr       = evt_bus.err.addr;
  assign err_info       = evt_bus.err.info;

  ukv_rd #(
      .PUT_EN(PUT_EN)
  ) u_dut (
      .clk     (core_clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus.unit),
      .rdcmd   (rdcmd_bus.dst),
      .txreq   (txreq_bus.src),
      .sent    (sent_bus.dst),
      .cpl     (cpl_bus.dst),
      .rdval   (rdval_bus.src),
      .stage   (stage_bus.dst),
      .copy_wr (copy_bus.dst),
      .value_rd(value_bus.dst),
      .image_rd(image_bus.dst),
      .evt     (evt_bus.src)
  );

endmodule
