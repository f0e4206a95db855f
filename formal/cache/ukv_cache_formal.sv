// Cache entry control formal harness

module ukv_cache_formal
  import ukv_pkg::*;
  import ukv_cache_pkg::*;
#(
    parameter  int unsigned ENTRIES     = 4,
    parameter  int unsigned QUEUE_DEPTH = 2,
    localparam int unsigned IDX_W       = $clog2(ENTRIES),
    localparam int unsigned KEEP_W      = HASH_W - IDX_W,
    localparam int unsigned COUNT_W     = 4
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic      [      NUM_TABLES-1:0]                  cache_enable,
    input logic      [      NUM_TABLES-1:0]                  cache_flush,
    input logic      [      NUM_TABLES-1:0][FLUSH_GEN_W-1:0] flush_gen,
    input logic      [         STAMP_W-1:0]                  stamp,
    input logic      [                31:0]                  lifetime,
    input logic                                              look_valid,
    input logic      [           CTX_W-1:0]                  look_ctx,
    input logic      [         TABLE_W-1:0]                  look_table,
    input logic      [          HASH_W-1:0]                  look_hash,
    input logic                                              cmd_valid,
    input copy_cmd_t                                         cmd,
    input logic                                              line_done,
    input logic                                              fail_ready,
    input logic                                              fill_valid,
    input logic                                              fill_first,
    input logic                                              fill_last,
    input logic      [CACHE_LINE_IDX_W-1:0]                  fill_line,
    input fill_t                                             fill_in
);

  logic                               check_match;
  logic        [           IDX_W-1:0] check_idx;
  logic        [         TABLE_W-1:0] check_table;
  logic        [          KEEP_W-1:0] check_tag;
  logic                               pin_req;
  logic        [           IDX_W-1:0] pin_idx;
  logic                               pin_ok;
  logic                               unpin;
  logic        [           IDX_W-1:0] unpin_idx;
  logic                               read_valid;
  logic        [           IDX_W-1:0] read_idx;
  copy_read_t                         read_tag;
  logic                               line_we;
  logic        [           IDX_W-1:0] line_idx;
  logic        [CACHE_LINE_IDX_W-1:0] line_line;
  logic                               commit;
  logic        [           IDX_W-1:0] commit_idx;
  entry_meta_t                        commit_meta;
  logic                               meta_re;
  logic        [           IDX_W-1:0] meta_raddr;
  entry_meta_t                        meta_rdata;
  logic                               fail_valid;
  logic                               hint_valid;
  logic        [           CTX_W-1:0] hint_ctx;
  logic                               count_fill;
  logic                               count_drop;
  logic        [           CTX_W-1:0] fail_ctx;

  ukv_cache_entries #(
      .ENTRIES(ENTRIES)
  ) u_entries (
      .clk         (clk),
      .rst_n       (rst_n),
      .cache_enable(cache_enable),
      .cache_flush (cache_flush),
      .flush_gen   (flush_gen),
      .stamp_top   (stamp[STAMP_W-1-:2]),
      .look_valid  (look_valid),
      .look_ctx    (look_ctx),
      .look_table  (look_table),
      .look_hash   (look_hash),
      .hint_valid  (hint_valid),
      .hint_ctx    (hint_ctx),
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
      .fill_valid  (fill_valid),
      .fill_first  (fill_first),
      .fill_last   (fill_last),
      .fill_line   (fill_line),
      .fill_in     (fill_in),
      .line_we     (line_we),
      .line_idx    (line_idx),
      .line_line   (line_line),
      .commit      (commit),
      .commit_idx  (commit_idx),
      .commit_meta (commit_meta),
      .count_fill  (count_fill),
      .count_drop  (count_drop)
  );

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

  ukv_cache_copy #(
      .ENTRIES    (ENTRIES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd         (cmd),
      .stamp       (stamp),
      .lifetime    (lifetime),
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

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Follow requests until decided and lines until returned
  logic [COUNT_W-1:0] undecided;
  logic [COUNT_W-1:0] lines_out;
  logic               pin_take;

  assign pin_take = pin_req && pin_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      undecided <= '0;
      lines_out <= '0;
    end else begin
      undecided <= undecided + COUNT_W'(cmd_valid) - COUNT_W'(pin_take || fail_valid);
      lines_out <= lines_out + COUNT_W'(read_valid) - COUNT_W'(line_done);
    end
  end

  // Follow the reading copy, the lines each entry's last commit wrote, and the fill
  logic                          copy_on;
  logic        [      IDX_W-1:0] copy_idx;
  logic                          copy_dirty;
  logic        [CACHE_LINES-1:0] line_good      [ENTRIES];
  entry_meta_t                   entry_meta     [ENTRIES];
  logic        [CACHE_LINES-1:0] fill_wrote;
  logic        [CACHE_LINES-1:0] fill_wrote_now;
  logic                          fill_on;
  logic        [    TABLE_W-1:0] fill_table;
  logic                          fill_flushed;
  logic                          fill_start;
  logic        [    TABLE_W-1:0] table_now;

  assign fill_start = u_entries.start;
  assign table_now = fill_start ? u_entries.f0_fill.table_id : fill_table;
  assign fill_wrote_now = (fill_start ? '0 : fill_wrote) |
      (line_we ? (CACHE_LINES'(1) << line_line) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_on      <= 1'b0;
      copy_dirty   <= 1'b0;
      fill_on      <= 1'b0;
      fill_flushed <= 1'b0;
      fill_wrote   <= '0;
    end else begin
      if (pin_take) begin
        copy_on    <= 1'b1;
        copy_idx   <= pin_idx;
        copy_dirty <= 1'b0;
      end else begin
        if (unpin) begin
          copy_on <= 1'b0;
        end
        if ((line_we && line_idx == copy_idx) || (commit && commit_idx == copy_idx)) begin
          copy_dirty <= 1'b1;
        end
      end
      if (fill_start) begin
        fill_on    <= 1'b1;
        fill_table <= u_entries.f0_fill.table_id;
      end
      if (fill_start || fill_on) begin
        fill_flushed <= (!fill_start && fill_flushed) || cache_flush[table_now] ||
            !cache_enable[table_now];
      end
      fill_wrote <= fill_wrote_now;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_shadow
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        line_good[entry] <= '0;
      end else if (commit && commit_idx == IDX_W'(entry)) begin
        line_good[entry]  <= fill_wrote_now;
        entry_meta[entry] <= commit_meta;
      end else if (line_we && line_idx == IDX_W'(entry)) begin
        line_good[entry] <= line_good[entry] & ~(CACHE_LINES'(1) << line_line);
      end
    end
  end

  // Follow expiry and commits a cycle back
  logic [ENTRIES-1:0] expire_q;
  logic [ENTRIES-1:0] commit_q;
  logic [ENTRIES-1:0] expire_now;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_expire
    assign expire_now[entry] = u_entries.valid[entry] &&
        (u_entries.stamp_top_q == u_entries.top[entry] + 2'd2) &&
        !(commit && commit_idx == IDX_W'(entry));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expire_q <= '0;
      commit_q <= '0;
    end else begin
      expire_q <= expire_now;
      commit_q <= commit ? (ENTRIES'(1) << commit_idx) : '0;
    end
  end

  // Environment: requests fit the queue and lines return only after their reads
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (cmd_valid) begin
      assume (undecided < COUNT_W'(QUEUE_DEPTH));
    end
    if (line_done) begin
      assume (lines_out != '0);
    end
  end

  // Properties
  logic [CACHE_LINES-1:0] copy_mask;
  logic [CACHE_LINES-1:0] commit_mask;

  assign copy_mask   = CACHE_LINES'((1 << u_copy.c_meta.copy_lines) - 1);
  assign commit_mask = CACHE_LINES'((1 << commit_meta.copy_lines) - 1);

  always_comb begin
    if (started && rst_n) begin
      // A copy pins an entry with every line of its last fill and reads only those
      if (pin_take) begin
        assert (u_copy.c_meta == entry_meta[pin_idx]);
        assert ((line_good[pin_idx] & copy_mask) == copy_mask);
      end
      if (read_valid) begin
        assert (copy_on && read_idx == copy_idx && !copy_dirty);
        assert (line_good[read_idx][read_tag.line]);
      end

      // No fill writes or commits into a pinned entry
      if (line_we) begin
        assert (!u_entries.pin[line_idx]);
      end
      if (commit) begin
        assert (!u_entries.pin[commit_idx]);
        assert (fill_wrote_now == commit_mask);
      end

      // No fill commits across a flush since its first line or its admission generation
      if (commit) begin
        assert (cache_enable[table_now] && !cache_flush[table_now]);
        assert (flush_gen[table_now] == u_entries.meta.flush_gen);
        assert (fill_start || !fill_flushed);
      end

      // Pins follow the reading copy alone, so none leaks
      assert (u_entries.pin == (copy_on ? (ENTRIES'(1) << copy_idx) : '0));
      assert (copy_on == u_copy.r_valid);
      if (unpin) begin
        assert (u_entries.pin[unpin_idx]);
      end

      // An entry is cleared the cycle after its stamp bits come round
      assert ((u_entries.valid & expire_q & ~commit_q) == '0);
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (read_valid && read_tag.last && read_tag.line == 2'd3);
      cover (fail_valid);
      cover (u_entries.start && u_entries.start_pinned);
      cover (u_entries.alive && u_entries.bank_lost);
      cover (commit && u_copy.r_valid);
      cover (u_entries.fill_active && cache_flush != '0);
      cover (expire_now != '0);
      cover (hint_valid);
    end
  end

  // Outputs checked elsewhere
  logic unused_outputs;
  assign unused_outputs = ^{hint_ctx, count_fill, count_drop, fail_ctx, read_tag.ctx,
      read_tag.first, read_tag.meta};

endmodule
