// Object cache testbench wrapper

module ukv_cache_tb
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Cycle stamp, free-running, loaded when stamp_load is set
    input  logic               stamp_load,
    input  logic [STAMP_W-1:0] stamp_value,
    output logic [STAMP_W-1:0] stamp,

    // Configuration
    input logic [            NUM_TABLES-1:0] cache_enable,
    input logic [NUM_TABLES*FLUSH_GEN_W-1:0] flush_gen,
    input logic [                      31:0] lifetime,
    input logic [            NUM_TABLES-1:0] cache_flush,

    // Admissions
    input logic               admit_valid,
    input logic [  CTX_W-1:0] admit_ctx,
    input logic               admit_drop,
    input logic               admit_is_put,
    input logic [        2:0] admit_status,
    input logic [TABLE_W-1:0] admit_table,
    input logic [ HASH_W-1:0] admit_hash,

    // Hints
    output logic             hint_valid,
    output logic [CTX_W-1:0] hint_ctx,

    // Copy requests
    input logic               copy_valid,
    input logic [  CTX_W-1:0] copy_ctx,
    input logic [TABLE_W-1:0] copy_table,
    input logic [ HASH_W-1:0] copy_hash,

    // Region writes
    output logic                  region_valid,
    input  logic                  region_ready,
    output logic [     CTX_W-1:0] region_ctx,
    output logic [LINE_IDX_W-1:0] region_line,
    output logic [    DATA_W-1:0] region_data,

    // Copy outcomes
    output logic                      val_valid,
    input  logic                      val_ready,
    output logic [         CTX_W-1:0] val_ctx,
    output logic                      val_copied,
    output logic [   LINE_ADDR_W-1:0] val_line_addr,
    output logic [   OBJ_LINES_W-1:0] val_slot_lines,
    output logic [CACHE_LINE_IDX_W:0] val_copy_lines,
    output logic [       STAMP_W-1:0] val_stamp,
    output logic [        DATA_W-1:0] val_data,

    // Fill lines
    input logic                        fill_valid,
    input logic                        fill_first,
    input logic                        fill_last,
    input logic [CACHE_LINE_IDX_W-1:0] fill_line,
    input logic [          DATA_W-1:0] fill_data,
    input logic [         TABLE_W-1:0] fill_table,
    input logic [          HASH_W-1:0] fill_hash,
    input logic [     LINE_ADDR_W-1:0] fill_line_addr,
    input logic [     OBJ_LINES_W-1:0] fill_slot_lines,
    input logic [         STAMP_W-1:0] fill_stamp,
    input logic [     FLUSH_GEN_W-1:0] fill_flush_gen,

    // Events
    output logic stat_fills,
    output logic stat_fill_drops,
    output logic stat_other
);

  // Hold the clock until the bench drives reset. The bench raises the clock at
  // time zero, and with random initial values that edge can meet a random
  // rst_n, which would fire the bound checker on random state.
  logic reset_seen = 1'b0;
  logic core_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign core_clk = clk & (reset_seen | !rst_n);

  // Step the stamp, or load it for a test near a wrap
  always_ff @(posedge core_clk) begin
    if (stamp_load) stamp <= stamp_value;
    else stamp <= stamp + 1'b1;
  end

  ukv_cfg_if cfg_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_admit_if admit_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_hint_if hint_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_copy_if copy_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_bufwr_if region_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_cacheval_if val_bus (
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

  // Build the settings, every table enabled
  always_comb begin
    cfg_bus.cfg             = '0;
    cfg_bus.cfg.lifetime    = lifetime;
    cfg_bus.cfg.cache_flush = cache_flush;
    for (int index = 0; index < NUM_TABLES; index++) begin
      cfg_bus.cfg.tables[index].enable       = 1'b1;
      cfg_bus.cfg.tables[index].cache_enable = cache_enable[index];
      cfg_bus.cfg.tables[index].flush_gen    = flush_gen[index*FLUSH_GEN_W+:FLUSH_GEN_W];
    end
  end

  // Admissions, with the fields the cache does not use held at zero
  always_comb begin
    admit_bus.free_valid     = 1'b0;
    admit_bus.free_ctx       = '0;
    admit_bus.free_count     = '0;
    admit_bus.claim          = 1'b0;
    admit_bus.admit_valid    = admit_valid;
    admit_bus.admit          = '0;
    admit_bus.admit.ctx      = admit_ctx;
    admit_bus.admit.drop     = admit_drop;
    admit_bus.admit.is_put   = admit_is_put;
    admit_bus.admit.status   = status_e'(admit_status);
    admit_bus.admit.table_id = admit_table;
    admit_bus.admit.hash     = admit_hash;
    admit_bus.key_rec        = '0;
    admit_bus.cond           = '0;
    admit_bus.reply          = '0;
  end

  assign hint_valid = hint_bus.valid;
  assign hint_ctx   = hint_bus.hint_ctx;

  always_comb begin
    copy_bus.valid        = copy_valid;
    copy_bus.cmd.ctx      = copy_ctx;
    copy_bus.cmd.table_id = copy_table;
    copy_bus.cmd.hash     = copy_hash;
  end

  assign region_valid     = region_bus.valid;
  assign region_bus.ready = region_ready;
  assign region_ctx       = region_bus.ctx;
  assign region_line      = region_bus.line;
  assign region_data      = region_bus.data;

  assign val_valid        = val_bus.valid;
  assign val_bus.ready    = val_ready;
  assign val_ctx          = val_bus.msg.ctx;
  assign val_copied       = val_bus.msg.copied;
  assign val_line_addr    = val_bus.msg.line_addr;
  assign val_slot_lines   = val_bus.msg.slot_lines;
  assign val_copy_lines   = val_bus.msg.copy_lines;
  assign val_stamp        = val_bus.msg.stamp;
  assign val_data         = val_bus.msg.data;

  always_comb begin
    fill_bus.valid           = fill_valid;
    fill_bus.first           = fill_first;
    fill_bus.last            = fill_last;
    fill_bus.line            = fill_line;
    fill_bus.data            = fill_data;
    fill_bus.fill            = '0;
    fill_bus.fill.valid      = fill_valid;
    fill_bus.fill.table_id   = fill_table;
    fill_bus.fill.hash       = fill_hash;
    fill_bus.fill.line_addr  = fill_line_addr;
    fill_bus.fill.slot_lines = fill_slot_lines;
    fill_bus.fill.stamp      = fill_stamp;
    fill_bus.fill.flush_gen  = fill_flush_gen;
  end

  // Flag any event outside the cache's two counters
  always_comb begin
    logic [NUM_STATS-1:0] others;
    others = evt_bus.stat_inc;
    others[STAT_CACHE_FILLS] = 1'b0;
    others[STAT_CACHE_FILL_DROPS] = 1'b0;
    stat_other = |others || evt_bus.err_valid || evt_bus.inflight_inc || evt_bus.inflight_dec;
  end

  assign stat_fills      = evt_bus.stat_inc[STAT_CACHE_FILLS];
  assign stat_fill_drops = evt_bus.stat_inc[STAT_CACHE_FILL_DROPS];

  ukv_cache #(
      .TABLES(NUM_TABLES)
  ) u_dut (
      .clk   (core_clk),
      .rst_n (rst_n),
      .stamp (stamp),
      .cfg   (cfg_bus.unit),
      .admit (admit_bus.mon),
      .hint  (hint_bus.cache),
      .copy  (copy_bus.cache),
      .region(region_bus.src),
      .val   (val_bus.cache),
      .fill  (fill_bus.cache),
      .evt   (evt_bus.src)
  );

endmodule
