// Lock unit testbench wrapper

module ukv_lock_tb
  import ukv_pkg::*;
#(
    parameter bit          PUT_EN = 1'b1,
    parameter bit          IDO_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [          31:0]       lease,
    input logic [          31:0]       cpl_timeout,
    input logic [          15:0]       backoff_base,
    input logic [           3:0]       backoff_max,
    input logic [NUM_TABLES-1:0][15:0] table_req_id,
    input logic [NUM_TABLES-1:0]       table_ido,

    // Lock commands
    input logic                   cmd_valid,
    input logic [      CTX_W-1:0] cmd_ctx,
    input logic [            2:0] cmd_op,
    input logic                   cmd_is_put,
    input logic                   cmd_conditional,
    input logic                   cmd_delete_writes,
    input logic [LINE_ADDR_W-1:0] cmd_bucket_line,
    input logic [ SLOT_IDX_W-1:0] cmd_slot,
    input logic [    TABLE_W-1:0] cmd_table,
    input logic [LINE_ADDR_W-1:0] cmd_line_addr,
    input logic [OBJ_LINES_W-1:0] cmd_lines,
    input logic [  VERSION_W-1:0] cmd_version,
    input logic [    STAMP_W-1:0] cmd_deadline,

    // Lock events
    output logic                 evt_valid,
    output logic [    CTX_W-1:0] evt_ctx,
    output logic [          2:0] evt_kind,
    output logic [VERSION_W-1:0] evt_version,

    // CAS requests
    output logic        tx_valid,
    input  logic        tx_ready,
    output logic [ 2:0] tx_type,
    output logic [63:0] tx_addr,
    output logic [ 9:0] tx_tag,
    output logic [15:0] tx_req_id,
    output logic        tx_ido,
    output logic [63:0] tx_data,

    // Send notices from the PCIe transmit stream
    input logic       sent_valid,
    input logic [9:0] sent_tag,

    // Cancel bits to the transmit queue and its discard notices
    output logic [NUM_LOCK_SLOTS-1:0] cancel,
    input  logic                      discard_valid,
    input  logic [               9:0] discard_tag,

    // CAS completions
    input logic                 cpl_valid,
    input logic [          2:0] cpl_type,
    input logic [          9:0] cpl_tag,
    input logic [          2:0] cpl_status,
    input logic [          9:0] cpl_len,
    input logic [         11:0] cpl_byte_count,
    input logic [          6:0] cpl_lower_addr,
    input logic [VERSION_W-1:0] cpl_value,

    // Release writes
    output logic                   wr_valid,
    output logic [      CTX_W-1:0] wr_ctx,
    output logic                   wr_with_image,
    output logic                   wr_with_delete,
    output logic [LINE_ADDR_W-1:0] wr_bucket_line,
    output logic [ SLOT_IDX_W-1:0] wr_slot,
    output logic [    TABLE_W-1:0] wr_table,
    output logic [LINE_ADDR_W-1:0] wr_line_addr,
    output logic [OBJ_LINES_W-1:0] wr_lines,
    output logic [  VERSION_W-1:0] wr_release_version,
    input  logic                   wr_done_valid,
    input  logic [      CTX_W-1:0] wr_done_ctx,
    input  logic                   wr_done_skipped,
    output logic [    STAMP_W-1:0] wr_deadline,
    output logic [    STAMP_W-1:0] stamp,

    // Counters and error reports
    output logic [NUM_STATS-1:0] stat_inc,
    output logic                 err_valid,
    output logic [          3:0] err_code,
    output logic [         63:0] err_addr,
    output logic [         31:0] err_info,

    // Held lock records
    output logic [NUM_LOCK_SLOTS-1:0]                  hold_valid,
    output logic [NUM_LOCK_SLOTS-1:0][      CTX_W-1:0] hold_ctx,
    output logic [NUM_LOCK_SLOTS-1:0][LINE_ADDR_W-1:0] hold_line_addr,

    // Read-only lock records
    output logic [NUM_LOCK_SLOTS-1:0]                  rec_valid,
    output logic [NUM_LOCK_SLOTS-1:0]                  rec_released,
    output logic [NUM_LOCK_SLOTS-1:0][LINE_ADDR_W-1:0] rec_line_addr,
    output logic [NUM_LOCK_SLOTS-1:0][  VERSION_W-1:0] rec_version,
    output logic [NUM_LOCK_SLOTS-1:0][    STAMP_W-1:0] rec_release_stamp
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
  ukv_lock_if lock_bus (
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
  ukv_discard_if discard_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_cpl_if cpl_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_wrcmd_if wrcmd_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_lockrec_if lockrec_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_event_if evt_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );

  // Build the settings
  always_comb begin
    cfg_bus.cfg              = '0;
    cfg_bus.cfg.lease        = lease;
    cfg_bus.cfg.cpl_timeout  = cpl_timeout;
    cfg_bus.cfg.backoff_base = backoff_base;
    cfg_bus.cfg.backoff_max  = backoff_max;
    for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
      cfg_bus.cfg.tables[table_index].req_id     = table_req_id[table_index];
      cfg_bus.cfg.tables[table_index].ido_enable = table_ido[table_index];
      cfg_bus.cfg.tables[table_index].enable     = 1'b1;
    end
  end

  // Drive the commands
  assign lock_bus.cmd_valid         = cmd_valid;
  assign lock_bus.cmd.ctx           = cmd_ctx;
  assign lock_bus.cmd.op            = lock_op_e'(cmd_op);
  assign lock_bus.cmd.is_put        = cmd_is_put;
  assign lock_bus.cmd.conditional   = cmd_conditional;
  assign lock_bus.cmd.delete_writes = cmd_delete_writes;
  assign lock_bus.cmd.bucket_line   = cmd_bucket_line;
  assign lock_bus.cmd.slot          = cmd_slot;
  assign lock_bus.cmd.table_id      = cmd_table;
  assign lock_bus.cmd.line_addr     = cmd_line_addr;
  assign lock_bus.cmd.lines         = cmd_lines;
  assign lock_bus.cmd.version       = cmd_version;
  assign lock_bus.cmd.deadline      = cmd_deadline;

  assign evt_valid                  = lock_bus.evt_valid;
  assign evt_ctx                    = lock_bus.evt.ctx;
  assign evt_kind                   = lock_bus.evt.evt;
  assign evt_version                = lock_bus.evt.version;

  // Pass the CAS out and its completion in
  assign tx_valid                   = txreq_bus.valid;
  assign txreq_bus.ready            = tx_ready;
  assign tx_type                    = txreq_bus.hdr.ttype;
  assign tx_addr                    = txreq_bus.hdr.addr;
  assign tx_tag                     = txreq_bus.hdr.tag;
  assign tx_req_id                  = txreq_bus.hdr.req_id;
  assign tx_ido                     = txreq_bus.hdr.ido;
  assign tx_data                    = txreq_bus.data[63:0];

  always_comb begin
    cpl_bus.valid          = cpl_valid;
    cpl_bus.sop            = cpl_valid;
    cpl_bus.eop            = cpl_valid;
    cpl_bus.hdr            = '0;
    cpl_bus.hdr.ttype      = tlp_type_e'(cpl_type);
    cpl_bus.hdr.tag        = cpl_tag;
    cpl_bus.hdr.cpl_status = cpl_status_e'(cpl_status);
    cpl_bus.hdr.byte_count = cpl_byte_count;
    cpl_bus.hdr.len_dw     = cpl_len;
    cpl_bus.hdr.lower_addr = cpl_lower_addr;
    cpl_bus.data           = DATA_W'(cpl_value);
    cpl_bus.be             = BE_W'(4'hF);
  end

  assign sent_bus.valid         = sent_valid;
  assign sent_bus.tag           = sent_tag;
  assign cancel                 = discard_bus.cancel;
  assign discard_bus.valid      = discard_valid;
  assign discard_bus.tag        = discard_tag;

  // Pass the release writes out
  assign wr_valid               = wrcmd_bus.cmd_valid;
  assign wr_ctx                 = wrcmd_bus.cmd.ctx;
  assign wr_with_image          = wrcmd_bus.cmd.with_image;
  assign wr_with_delete         = wrcmd_bus.cmd.with_delete;
  assign wr_bucket_line         = wrcmd_bus.cmd.bucket_line;
  assign wr_slot                = wrcmd_bus.cmd.slot;
  assign wr_table               = wrcmd_bus.cmd.table_id;
  assign wr_line_addr           = wrcmd_bus.cmd.line_addr;
  assign wr_lines               = wrcmd_bus.cmd.lines;
  assign wr_release_version     = wrcmd_bus.cmd.release_version;
  assign wr_deadline            = wrcmd_bus.cmd.deadline;
  assign stamp                  = wrcmd_bus.stamp;
  assign wrcmd_bus.done_valid   = wr_done_valid;
  assign wrcmd_bus.done_ctx     = wr_done_ctx;
  assign wrcmd_bus.done_skipped = wr_done_skipped;

  assign stat_inc               = evt_bus.stat_inc;
  assign err_valid              = evt_bus.err_valid;
  assign err_code               = evt_bus.err.code;
  assign err_addr               = evt_bus.err.addr;
  assign err_info               = evt_bus.err.info;

  always_comb begin
    for (int slot = 0; slot < NUM_LOCK_SLOTS; slot++) begin
      hold_valid[slot]        = lockrec_bus.hold[slot].valid;
      hold_ctx[slot]          = lockrec_bus.hold[slot].ctx;
      hold_line_addr[slot]    = lockrec_bus.hold[slot].line_addr;
      rec_valid[slot]         = lockrec_bus.rec[slot].valid;
      rec_released[slot]      = lockrec_bus.rec[slot].released;
      rec_line_addr[slot]     = lockrec_bus.rec[slot].line_addr;
      rec_version[slot]       = lockrec_bus.rec[slot].version;
      rec_release_stamp[slot] = lockrec_bus.rec[slot].release_stamp;
    end
  end

  ukv_lock #(
      .PUT_EN(PUT_EN),
      .IDO_EN(IDO_EN),
      .TABLES(TABLES)
  ) u_lock (
      .clk    (core_clk),
      .rst_n  (rst_n),
      .cfg    (cfg_bus.unit),
      .lock   (lock_bus.lock),
      .txreq  (txreq_bus.src),
      .sent   (sent_bus.dst),
      .discard(discard_bus.lock),
      .cpl    (cpl_bus.dst),
      .wrcmd  (wrcmd_bus.lock),
      .lockrec(lockrec_bus.lock),
      .evt    (evt_bus.src)
  );

endmodule
