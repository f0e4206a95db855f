// Hot-object cache

module ukv_cache
  import ukv_pkg::*;
  import ukv_cache_pkg::*;
#(
    parameter int unsigned TABLES  = NUM_TABLES,
    parameter int unsigned ENTRIES = CACHE_ENTRIES
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                 [STAMP_W-1:0] stamp,
          ukv_cfg_if.unit                     cfg,
          ukv_admit_if.mon                    admit,
          ukv_hint_if.cache                   hint,
          ukv_copy_if.cache                   copy,
          ukv_bufwr_if.src                    region,
          ukv_cacheval_if.cache               val,
          ukv_fill_if.cache                   fill,
          ukv_event_if.src                    evt
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned KEEP_W = HASH_W - IDX_W;
  localparam int unsigned BANK_DEPTH = ENTRIES / 2 * CACHE_LINES;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  logic        [      NUM_TABLES-1:0]                  cache_enable;
  logic        [      NUM_TABLES-1:0]                  cache_flush;
  logic        [      NUM_TABLES-1:0][FLUSH_GEN_W-1:0] flush_gen;

  logic        [           IDX_W-1:0]                  check_idx;
  logic        [         TABLE_W-1:0]                  check_table;
  logic        [          KEEP_W-1:0]                  check_tag;
  logic                                                check_match;
  logic                                                pin_req;
  logic        [           IDX_W-1:0]                  pin_idx;
  logic                                                pin_ok;
  logic                                                unpin;
  logic        [           IDX_W-1:0]                  unpin_idx;
  logic                                                line_we;
  logic        [           IDX_W-1:0]                  line_idx;
  logic        [CACHE_LINE_IDX_W-1:0]                  line_line;
  logic                                                commit;
  logic        [           IDX_W-1:0]                  commit_idx;
  entry_meta_t                                         commit_meta;
  logic                                                count_fill;
  logic                                                count_drop;
  logic                                                meta_re;
  logic        [           IDX_W-1:0]                  meta_raddr;
  entry_meta_t                                         meta_rdata;
  logic                                                read_valid;
  logic        [           IDX_W-1:0]                  read_idx;
  copy_read_t                                          read_tag;
  logic                                                line_done;
  logic                                                fail_valid;
  logic        [           CTX_W-1:0]                  fail_ctx;
  logic                                                fail_ready;
  logic        [          DATA_W-1:0]                  fill_data;
  logic        [          DATA_W-1:0]                  bank_rdata   [2];
  logic                                                hint_valid;
  logic                                                region_valid;
  logic                                                val_valid;
  logic                                                fill_counted;
  logic                                                drop_counted;

  // Reset the unit from a registered copy of rst_n, so that the port drives only the gates that
  // hold the outputs low. The registers are still in reset in the first cycle after rst_n rises,
  // so a copy request or fill line offered in that cycle is lost. The neighbours hold their
  // valids low then.
  logic                                                unit_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // Table settings, with tables past TABLES never cached
  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_table
    assign cache_enable[table_index] = (table_index < TABLES) &&
        cfg.cfg.tables[table_index].cache_enable;
    assign flush_gen[table_index] = cfg.cfg.tables[table_index].flush_gen;
  end

  assign cache_flush = cfg.cfg.cache_flush;

  // Entry tags, pins and fill capture
  ukv_cache_entries #(
      .ENTRIES(ENTRIES)
  ) u_entries (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .cache_enable(cache_enable),
      .cache_flush (cache_flush),
      .flush_gen   (flush_gen),
      .stamp_top   (stamp[STAMP_W-1-:2]),
      .look_valid  (admit.admit_valid && !admit.admit.drop),
      .look_ctx    (admit.admit.ctx),
      .look_table  (admit.admit.table_id),
      .look_hash   (admit.admit.hash),
      .hint_valid  (hint_valid),
      .hint_ctx    (hint.hint_ctx),
      .check_idx   (check_idx),
      .check_table (check_table),
      .check_tag   (check_tag),
      .check_match (check_match),
      .pin_req     (pin_req),
      .pin_idx     (pin_idx),
      .pin_ok      (pin_ok),
      .unpin       (unpin),
      .unpin_idx   (unpin_idx),
      .read_busy   (read_valid),
      .read_bank   (read_idx[0]),
      .fill_valid  (fill.valid),
      .fill_first  (fill.first),
      .fill_last   (fill.last),
      .fill_line   (fill.line),
      .fill_in     (fill.fill),
      .line_we     (line_we),
      .line_idx    (line_idx),
      .line_line   (line_line),
      .commit      (commit),
      .commit_idx  (commit_idx),
      .commit_meta (commit_meta),
      .count_fill  (count_fill),
      .count_drop  (count_drop)
  );

  // Entry fields
  ukv_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(entry_meta_t))
  ) u_meta (
      .clk  (clk),
      .we   (commit),
      .waddr(commit_idx),
      .wdata(commit_meta),
      .re   (meta_re),
      .raddr(meta_raddr),
      .rdata(meta_rdata)
  );

  // Copy queue, re-check and line reads
  ukv_cache_copy #(
      .ENTRIES(ENTRIES)
  ) u_copy (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .cmd_valid   (copy.valid),
      .cmd         (copy.cmd),
      .stamp       (stamp),
      .lifetime    (cfg.cfg.lifetime),
      .cache_enable(cache_enable),
      .meta_re     (meta_re),
      .meta_raddr  (meta_raddr),
      .meta_rdata  (meta_rdata),
      .check_idx   (check_idx),
      .check_table (check_table),
      .check_tag   (check_tag),
      .check_match (check_match),
      .pin_req     (pin_req),
      .pin_idx     (pin_idx),
      .pin_ok      (pin_ok),
      .unpin       (unpin),
      .unpin_idx   (unpin_idx),
      .commit      (commit),
      .commit_idx  (commit_idx),
      .read_valid  (read_valid),
      .read_idx    (read_idx),
      .read_tag    (read_tag),
      .line_done   (line_done),
      .fail_valid  (fail_valid),
      .fail_ctx    (fail_ctx),
      .fail_ready  (fail_ready)
  );

  // Keep the answer line for its data RAM write
  always_ff @(posedge clk) begin
    if (fill.valid) begin
      fill_data <= fill.data;
    end
  end

  // Data RAM banks, split by the entry's low bit. A copy read takes the port, and the
  // entries drop a fill line that meets it.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic                   bank_read;
    logic                   bank_write;
    logic [BANK_ADDR_W-1:0] read_addr;
    logic [BANK_ADDR_W-1:0] write_addr;

    assign bank_read  = read_valid && (read_idx[0] == 1'(bank));
    assign bank_write = line_we && (line_idx[0] == 1'(bank));
    assign read_addr  = BANK_ADDR_W'({read_idx >> 1, read_tag.line});
    assign write_addr = BANK_ADDR_W'({line_idx >> 1, line_line});

    ukv_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DATA_W)
    ) u_data (
        .clk  (clk),
        .en   (bank_read || bank_write),
        .we   (!bank_read),
        .addr (bank_read ? read_addr : write_addr),
        .wdata(fill_data),
        .rdata(bank_rdata[bank])
    );
  end

  // Region writes and validator messages
  ukv_cache_out u_out (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .read_valid  (read_valid),
      .read_bank   (read_idx[0]),
      .read_tag    (read_tag),
      .bank_rdata  (bank_rdata),
      .line_done   (line_done),
      .fail_valid  (fail_valid),
      .fail_ctx    (fail_ctx),
      .fail_ready  (fail_ready),
      .region_valid(region_valid),
      .region_ready(region.ready),
      .region_ctx  (region.ctx),
      .region_line (region.line),
      .region_data (region.data),
      .val_valid   (val_valid),
      .val_ready   (val.ready),
      .val_msg     (val.msg)
  );

  // Count fills and drops
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      fill_counted <= 1'b0;
      drop_counted <= 1'b0;
    end else begin
      fill_counted <= count_fill;
      drop_counted <= count_drop;
    end
  end

  // Gate the outputs with rst_n itself. The registers behind them follow the copy, which is
  // still high in the first cycle of reset.
  assign hint.valid   = rst_n && hint_valid;
  assign region.valid = rst_n && region_valid;
  assign val.valid    = rst_n && val_valid;

  always_comb begin
    evt.stat_inc                        = '0;
    evt.stat_inc[STAT_CACHE_FILLS]      = rst_n && fill_counted;
    evt.stat_inc[STAT_CACHE_FILL_DROPS] = rst_n && drop_counted;
  end

  assign evt.err_valid = 1'b0;
  assign evt.err = '0;
  assign evt.inflight_inc = 1'b0;
  assign evt.inflight_inc_table = '0;
  assign evt.inflight_dec = 1'b0;
  assign evt.inflight_dec_table = '0;

endmodule
