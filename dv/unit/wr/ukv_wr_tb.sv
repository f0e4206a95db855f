// Write engine unit testbench wrapper

module ukv_wr_tb
  import ukv_pkg::*;
#(
    parameter bit          PUT_EN = 1'b1,
    parameter bit          IDO_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [NUM_TABLES-1:0][15:0] table_req_id,
    input logic [NUM_TABLES-1:0]       table_ido,
    input logic [          15:0]       completer_id,

    // Write commands and their dones
    input  logic                   cmd_valid,
    input  logic [      CTX_W-1:0] cmd_ctx,
    input  logic                   cmd_with_image,
    input  logic                   cmd_with_delete,
    input  logic [LINE_ADDR_W-1:0] cmd_bucket_line,
    input  logic [ SLOT_IDX_W-1:0] cmd_slot,
    input  logic [    TABLE_W-1:0] cmd_table,
    input  logic [LINE_ADDR_W-1:0] cmd_line_addr,
    input  logic [OBJ_LINES_W-1:0] cmd_lines,
    input  logic [  VERSION_W-1:0] cmd_release_version,
    input  logic [    STAMP_W-1:0] cmd_deadline,
    input  logic [    STAMP_W-1:0] stamp,
    output logic                   done_valid,
    output logic [      CTX_W-1:0] done_ctx,
    output logic                   done_skipped,

    // Interrupt requests
    input  logic        msi_valid,
    output logic        msi_ready,
    input  logic [63:0] msi_addr,
    input  logic [31:0] msi_data,

    // Image reads from the request data buffer
    output logic                  rd_req_valid,
    input  logic                  rd_req_ready,
    output logic [     CTX_W-1:0] rd_req_ctx,
    output logic [LINE_IDX_W-1:0] rd_req_line,
    input  logic                  rd_rsp_valid,
    input  logic [    DATA_W-1:0] rd_rsp_data,

    // Writes into the transmit queue
    output logic              tx_valid,
    input  logic              tx_ready,
    output logic              tx_sop,
    output logic              tx_eop,
    output logic [       2:0] tx_type,
    output logic [      63:0] tx_addr,
    output logic [       9:0] tx_len,
    output logic [       3:0] tx_first_be,
    output logic [       3:0] tx_last_be,
    output logic              tx_ido,
    output logic              tx_ro,
    output logic [      15:0] tx_req_id,
    output logic [DATA_W-1:0] tx_data,
    output logic [  BE_W-1:0] tx_be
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
  ukv_wrcmd_if wrcmd_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_msi_if msi_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_bufrd_if image_rd_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_txreq_if txreq_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );

  // Build the settings
  always_comb begin
    cfg_bus.cfg              = '0;
    cfg_bus.cfg.completer_id = completer_id;
    for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
      cfg_bus.cfg.tables[table_index].req_id     = table_req_id[table_index];
      cfg_bus.cfg.tables[table_index].ido_enable = table_ido[table_index];
      cfg_bus.cfg.tables[table_index].enable     = 1'b1;
    end
  end

  // Drive the commands and pass the dones out
  assign wrcmd_bus.cmd_valid           = cmd_valid;
  assign wrcmd_bus.cmd.ctx             = cmd_ctx;
  assign wrcmd_bus.cmd.with_image      = cmd_with_image;
  assign wrcmd_bus.cmd.with_delete     = cmd_with_delete;
  assign wrcmd_bus.cmd.bucket_line     = cmd_bucket_line;
  assign wrcmd_bus.cmd.slot            = cmd_slot;
  assign wrcmd_bus.cmd.table_id        = cmd_table;
  assign wrcmd_bus.cmd.line_addr       = cmd_line_addr;
  assign wrcmd_bus.cmd.lines           = cmd_lines;
  assign wrcmd_bus.cmd.release_version = cmd_release_version;
  assign wrcmd_bus.cmd.deadline        = cmd_deadline;
  assign wrcmd_bus.stamp               = stamp;
  assign done_valid                    = wrcmd_bus.done_valid;
  assign done_ctx                      = wrcmd_bus.done_ctx;
  assign done_skipped                  = wrcmd_bus.done_skipped;

  assign msi_bus.valid                 = msi_valid;
  assign msi_ready                     = msi_bus.ready;
  assign msi_bus.addr                  = msi_addr;
  assign msi_bus.data                  = msi_data;

  // Answer image reads from the bench
  assign rd_req_valid                  = image_rd_bus.req_valid;
  assign image_rd_bus.req_ready        = rd_req_ready;
  assign rd_req_ctx                    = image_rd_bus.req_ctx;
  assign rd_req_line                   = image_rd_bus.req_line;
  assign image_rd_bus.rsp_valid        = rd_rsp_valid;
  assign image_rd_bus.rsp_data         = rd_rsp_data;

  // Pass the writes out
  assign tx_valid                      = txreq_bus.valid;
  assign txreq_bus.ready               = tx_ready;
  assign tx_sop                        = txreq_bus.sop;
  assign tx_eop                        = txreq_bus.eop;
  assign tx_type                       = txreq_bus.hdr.ttype;
  assign tx_addr                       = txreq_bus.hdr.addr;
  assign tx_len                        = txreq_bus.hdr.len_dw;
  assign tx_first_be                   = txreq_bus.hdr.first_be;
  assign tx_last_be                    = txreq_bus.hdr.last_be;
  assign tx_ido                        = txreq_bus.hdr.ido;
  assign tx_ro                         = txreq_bus.hdr.ro;
  assign tx_req_id                     = txreq_bus.hdr.req_id;
  assign tx_data                       = txreq_bus.data;
  assign tx_be                         = txreq_bus.be;

  ukv_wr #(
      .PUT_EN(PUT_EN),
      .IDO_EN(IDO_EN),
      .TABLES(TABLES)
  ) u_wr (
      .clk     (core_clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus.unit),
      .wrcmd   (wrcmd_bus.wr),
      .msi     (msi_bus.dst),
      .image_rd(image_rd_bus.src),
      .txreq   (txreq_bus.src)
  );

endmodule
