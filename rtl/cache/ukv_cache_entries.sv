// Cache entry tags, pins and fill capture

module ukv_cache_entries
  import ukv_pkg::*;
  import ukv_cache_pkg::*;
#(
    parameter  int unsigned ENTRIES = CACHE_ENTRIES,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned KEEP_W  = HASH_W - IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Table settings and the free-running stamp
    input logic [NUM_TABLES-1:0]                  cache_enable,
    input logic [NUM_TABLES-1:0]                  cache_flush,
    input logic [NUM_TABLES-1:0][FLUSH_GEN_W-1:0] flush_gen,
    input logic [           1:0]                  stamp_top,

    // Lookup of each admission
    input  logic               look_valid,
    input  logic [  CTX_W-1:0] look_ctx,
    input  logic [TABLE_W-1:0] look_table,
    input  logic [ HASH_W-1:0] look_hash,
    output logic               hint_valid,
    output logic [  CTX_W-1:0] hint_ctx,

    // Re-check and pin of a copy
    input  logic [  IDX_W-1:0] check_idx,
    input  logic [TABLE_W-1:0] check_table,
    input  logic [ KEEP_W-1:0] check_tag,
    output logic               check_match,
    input  logic               pin_req,
    input  logic [  IDX_W-1:0] pin_idx,
    output logic               pin_ok,
    input  logic               unpin,
    input  logic [  IDX_W-1:0] unpin_idx,

    // Data RAM bank that a copy reads in this cycle
    input logic read_busy,
    input logic read_bank,

    // Answer lines from the transmit unit
    input logic                         fill_valid,
    input logic                         fill_first,
    input logic                         fill_last,
    input logic  [CACHE_LINE_IDX_W-1:0] fill_line,
    input fill_t                        fill_in,

    // Data RAM write of the registered line
    output logic                        line_we,
    output logic [           IDX_W-1:0] line_idx,
    output logic [CACHE_LINE_IDX_W-1:0] line_line,

    // Entry commit and register-file write
    output logic                    commit,
    output logic        [IDX_W-1:0] commit_idx,
    output entry_meta_t             commit_meta,

    // Counter events
    output logic count_fill,
    output logic count_drop
);

  logic  [         ENTRIES-1:0] valid;
  logic  [         ENTRIES-1:0] pin;
  logic  [         TABLE_W-1:0] table_id     [ENTRIES];
  logic  [          KEEP_W-1:0] tag          [ENTRIES];
  logic  [                 1:0] top          [ENTRIES];
  logic  [                 1:0] stamp_top_q;

  // Registered answer line
  logic                         f0_valid;
  logic                         f0_first;
  logic                         f0_last;
  logic  [CACHE_LINE_IDX_W-1:0] f0_line;
  fill_t                        f0_fill;

  // Fill in progress
  logic                         fill_active;
  logic                         fill_flushed;
  logic  [           IDX_W-1:0] fill_idx;
  logic  [CACHE_LINE_IDX_W-1:0] fill_next;
  fill_t                        fill_meta;

  logic  [           IDX_W-1:0] f0_idx;
  logic                         start;
  logic                         start_pinned;
  logic                         alive;
  logic                         in_order;
  logic                         bank_lost;
  logic                         line_ok;
  logic                         overrun;
  fill_t                        meta;
  logic                         commit_ok;
  logic  [         ENTRIES-1:0] set_vec;
  logic  [         ENTRIES-1:0] clear_vec;
  logic  [         ENTRIES-1:0] pin_set;
  logic  [         ENTRIES-1:0] pin_clear;

  // Look up the admission
  logic  [           IDX_W-1:0] look_idx;
  logic                         look_hit;

  assign look_idx = look_hash[IDX_W-1:0];
  assign look_hit = valid[look_idx] && (table_id[look_idx] == look_table) &&
      (tag[look_idx] == look_hash[HASH_W-1:IDX_W]) && cache_enable[look_table];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hint_valid <= 1'b0;
    end else begin
      hint_valid <= look_valid && look_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (look_valid) begin
      hint_ctx <= look_ctx;
    end
  end

  // Compare the tag of a copy
  assign check_match = valid[check_idx] && (table_id[check_idx] == check_table) &&
      (tag[check_idx] == check_tag);

  // Register the answer line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f0_valid <= 1'b0;
    end else begin
      f0_valid <= fill_valid && (!fill_first || fill_in.valid);
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      f0_first <= fill_first;
      f0_last  <= fill_last;
      f0_line  <= fill_line;
      f0_fill  <= fill_in;
    end
  end

  // Take or drop the line. A first line into a pinned entry drops the whole fill, and so
  // does any line whose bank a copy reads in the same cycle or that comes out of order.
  assign f0_idx = f0_fill.hash[IDX_W-1:0];
  assign start = f0_valid && f0_first;
  assign start_pinned = pin[f0_idx];
  assign alive = start ? !start_pinned : (f0_valid && fill_active);
  assign line_idx = start ? f0_idx : fill_idx;
  assign line_line = f0_line;
  assign in_order = f0_line == (start ? '0 : fill_next);
  assign bank_lost = read_busy && (read_bank == line_idx[0]);
  assign line_ok = in_order && !bank_lost;
  assign line_we = alive && line_ok;

  // Drop a fill whose line 3 is not its last, which would wrap the line index
  assign overrun = line_we && !f0_last && (f0_line == '1);

  // Commit after the last line while the table keeps its generation and cache bit. The
  // generation compare alone would pass a fill across 65,536 flushes, so a flush or a
  // clear cache bit seen during the fill also stops it.
  assign meta = start ? f0_fill : fill_meta;
  assign commit_ok = cache_enable[meta.table_id] && !cache_flush[meta.table_id] &&
      (flush_gen[meta.table_id] == meta.flush_gen) && (start || !fill_flushed);
  assign commit = line_we && f0_last && commit_ok;
  assign commit_idx = line_idx;
  assign commit_meta = '{
          line_addr: meta.line_addr,
          slot_lines: meta.slot_lines,
          copy_lines: {1'b0, f0_line} + 1'b1,
          stamp: meta.stamp
      };

  assign count_fill = commit;
  assign count_drop = (start && start_pinned) || (alive && !line_ok) ||
      (line_we && f0_last && !commit_ok) || overrun;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_active <= 1'b0;
    end else if (f0_valid) begin
      fill_active <= line_we && !f0_last && !overrun;
    end
  end

  // Note a flush of the fill's table between its lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_flushed <= 1'b0;
    end else if (start) begin
      fill_flushed <= !commit_ok;
    end else if (fill_active) begin
      fill_flushed <= fill_flushed || cache_flush[fill_meta.table_id] ||
          !cache_enable[fill_meta.table_id];
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fill_idx  <= f0_idx;
      fill_meta <= f0_fill;
    end
    if (f0_valid) begin
      fill_next <= f0_line + 1'b1;
    end
  end

  // Clear entries at a fill's first line, on a flush of their table and at expiry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_top_q <= '0;
    end else begin
      stamp_top_q <= stamp_top;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    assign set_vec[entry] = commit && (commit_idx == IDX_W'(entry));
    assign clear_vec[entry] = (start && !start_pinned && (f0_idx == IDX_W'(entry))) ||
        cache_flush[table_id[entry]] || (stamp_top_q == top[entry] + 2'd2);
    assign pin_set[entry] = pin_req && pin_ok && (pin_idx == IDX_W'(entry));
    assign pin_clear[entry] = unpin && (unpin_idx == IDX_W'(entry));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      pin   <= '0;
    end else begin
      valid <= set_vec | (valid & ~clear_vec);
      pin   <= pin_set | (pin & ~pin_clear);
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      table_id[commit_idx] <= meta.table_id;
      tag[commit_idx]      <= meta.hash[HASH_W-1:IDX_W];
      top[commit_idx]      <= meta.stamp[STAMP_W-1-:2];
    end
  end

  // Grant a pin to a valid entry that no fill claims in the same cycle
  assign pin_ok = valid[pin_idx] && !(start && (f0_idx == pin_idx));

  // The request flag of a held fill was checked at its first line
  logic unused_meta;
  assign unused_meta = meta.valid;

endmodule
