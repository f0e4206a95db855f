// Hot-object cache checker

module ukv_cache_chk
  import ukv_pkg::*;
  import ukv_cache_pkg::*;
#(
    parameter  int unsigned ENTRIES = CACHE_ENTRIES,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // The unit's registers and the models of their state reset from this copy of rst_n, a cycle
    // behind the port
    input logic unit_rst_n,

    // Unit ports
    input logic                       hint_valid,
    input logic                       copy_valid,
    input logic      [     CTX_W-1:0] copy_ctx,
    input logic                       region_valid,
    input logic                       region_ready,
    input logic      [     CTX_W-1:0] region_ctx,
    input logic      [LINE_IDX_W-1:0] region_line,
    input logic      [    DATA_W-1:0] region_data,
    input logic                       val_valid,
    input logic                       val_ready,
    input copy_val_t                  val_msg,
    input logic                       fill_valid,
    input logic                       stat_fill,
    input logic                       stat_drop,

    // Table settings
    input logic [NUM_TABLES-1:0]                  cache_enable,
    input logic [NUM_TABLES-1:0]                  cache_flush,
    input logic [NUM_TABLES-1:0][FLUSH_GEN_W-1:0] flush_gen,

    // Entries
    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] pin,
    input logic [        1:0] top        [ENTRIES],
    input logic [        1:0] stamp_top_q,

    // Fill capture
    input logic                               start,
    input logic                               start_pinned,
    input logic                               alive,
    input logic                               bank_lost,
    input logic                               fill_active,
    input logic                               f0_last,
    input logic                               line_we,
    input logic        [           IDX_W-1:0] line_idx,
    input logic        [CACHE_LINE_IDX_W-1:0] line_line,
    input logic        [         TABLE_W-1:0] fill_table,
    input logic        [     FLUSH_GEN_W-1:0] fill_gen,
    input logic                               commit,
    input logic        [           IDX_W-1:0] commit_idx,
    input entry_meta_t                        commit_meta,

    // Copy engine
    input logic                               pin_take,
    input logic        [           IDX_W-1:0] pin_idx,
    input entry_meta_t                        pin_meta,
    input logic                               unpin,
    input logic        [           IDX_W-1:0] unpin_idx,
    input logic                               read_valid,
    input logic        [           IDX_W-1:0] read_idx,
    input logic        [CACHE_LINE_IDX_W-1:0] read_line,
    input logic        [  CACHE_LINE_IDX_W:0] read_lines,
    input logic                               fail_valid,
    input logic                               engine_busy,
    input logic                               r_valid,
    input logic        [           IDX_W-1:0] r_idx
);

  localparam int unsigned SEQ_W = 32;

  // Stay quiet in reset and in the cycle after
  // These checks start in reset, so they carry their own disable
  logic quiet;

  assign quiet = !hint_valid && !region_valid && !val_valid && !stat_fill && !stat_drop;

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> quiet)
  else $error("cache output raised in reset");

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> quiet)
  else $error("cache output raised in the cycle after reset");

  // The unit is still in reset in the first cycle after rst_n rises and would lose a request or
  // line offered then
  a_no_input_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 rst_n |->
      !copy_valid && !fill_valid)
  else $error("copy request or fill line in the first cycle after reset");

  // Handshakes hold until taken
  a_region_hold :
  assert property (@(posedge clk) disable iff (!rst_n) region_valid && !region_ready |=>
      region_valid && $stable(
      region_ctx
  ) && $stable(
      region_line
  ) && $stable(
      region_data
  ))
  else $error("cache region write changed before it was taken");

  a_val_hold :
  assert property (@(posedge clk) disable iff (!rst_n) val_valid && !val_ready |=>
      val_valid && $stable(
      val_msg
  ))
  else $error("cache validator message changed before it was taken");

  // Track the requests of each context
  logic [NUM_CTX-1:0] queued;
  logic               val_take;

  assign val_take = val_valid && val_ready;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      queued <= '0;
    end else begin
      if (val_take) begin
        queued[val_msg.ctx] <= 1'b0;
      end
      if (copy_valid) begin
        queued[copy_ctx] <= 1'b1;
      end
    end
  end

  a_one_per_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid |-> !queued[copy_ctx])
  else $error("second copy request of context %0d", copy_ctx);

  a_message_once :
  assert property (@(posedge clk) disable iff (!rst_n) val_take |-> queued[val_msg.ctx])
  else $error("copy message for context %0d without a request", val_msg.ctx);

  a_message_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !engine_busy |-> queued == '0)
  else $error("copy engine idle with requests unanswered");

  a_copied_lines :
  assert property (@(posedge clk) disable iff (!rst_n) val_valid && val_msg.copied |->
      val_msg.copy_lines >= 3'd1 && val_msg.copy_lines <= 3'(CACHE_LINES))
  else $error("copy message with %0d lines", val_msg.copy_lines);

  // Pins follow the copy that reads, so they never go below zero and return to zero
  logic [ENTRIES-1:0] pin_expect;

  assign pin_expect = r_valid ? (ENTRIES'(1) << r_idx) : '0;

  a_pin_twice :
  assert property (@(posedge clk) disable iff (!rst_n) pin_take |->
      !pin[pin_idx] || (unpin && unpin_idx == pin_idx))
  else $error("entry %0d pinned twice", pin_idx);

  a_unpin :
  assert property (@(posedge clk) disable iff (!rst_n) unpin |-> pin[unpin_idx])
  else $error("entry %0d unpinned below zero", unpin_idx);

  a_pin_reader :
  assert property (@(posedge clk) disable iff (!rst_n) pin == pin_expect)
  else $error("pins %h do not match the copy that reads", pin);

  a_pin_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !engine_busy |-> pin == '0)
  else $error("pins left while the copy engine is idle");

  a_pin_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pin_take |-> valid[pin_idx])
  else $error("invalid entry %0d pinned", pin_idx);

  // Fills never write a pinned entry
  a_fill_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) line_we |-> !pin[line_idx])
  else $error("fill line written into pinned entry %0d", line_idx);

  a_fill_port :
  assert property (@(posedge clk) disable iff (!rst_n) line_we |->
      !(read_valid && read_idx[0] == line_idx[0]))
  else $error("fill line and copy read on one data bank");

  // Lines written by the fill in progress
  logic [CACHE_LINES-1:0] written;
  logic [CACHE_LINES-1:0] written_now;

  assign written_now = (start ? '0 : written) | (line_we ? (CACHE_LINES'(1) << line_line) : '0);

  always_ff @(posedge clk) begin
    if (line_we) begin
      written <= written_now;
    end
  end

  a_commit_lines :
  assert property (@(posedge clk) disable iff (!rst_n) commit |->
      written_now == CACHE_LINES'((1 << commit_meta.copy_lines) - 1))
  else
    $error(
        "entry %0d committed with lines %b of %0d", commit_idx, written_now, commit_meta.copy_lines
    );

  // Entries become valid only at a commit
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] commit_vec_q;

  always_ff @(posedge clk) begin
    valid_q      <= valid;
    commit_vec_q <= commit ? (ENTRIES'(1) << commit_idx) : '0;
  end

  a_valid_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (valid & ~valid_q & ~commit_vec_q) == '0)
  else $error("entry became valid without a commit");

  // No commit across a flush or a clear cache bit since the first line
  logic                   fill_flush_seen;
  logic [FLUSH_GEN_W-1:0] gen_at_first;
  logic                   flush_now;

  assign flush_now = cache_flush[fill_table] || !cache_enable[fill_table];

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      fill_flush_seen <= 1'b0;
    end else if (start) begin
      fill_flush_seen <= flush_now;
    end else begin
      fill_flush_seen <= fill_flush_seen || flush_now;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      gen_at_first <= flush_gen[fill_table];
    end
  end

  a_commit_flush :
  assert property (@(posedge clk) disable iff (!rst_n) commit |->
      !flush_now && (start || !fill_flush_seen) &&
      flush_gen[fill_table] == fill_gen && (start || gen_at_first == fill_gen))
  else $error("fill committed across a flush of table %0d", fill_table);

  // Number each fill and record the fill that wrote each line
  logic        [SEQ_W-1:0] next_seq;
  logic        [SEQ_W-1:0] fill_seq;
  logic        [SEQ_W-1:0] line_seq     [ENTRIES] [CACHE_LINES];
  logic        [SEQ_W-1:0] entry_seq    [ENTRIES];
  entry_meta_t             entry_meta   [ENTRIES];
  logic        [SEQ_W-1:0] copy_seq;
  logic        [SEQ_W-1:0] fill_seq_now;

  assign fill_seq_now = start ? next_seq : fill_seq;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      next_seq <= SEQ_W'(1);
    end else if (start) begin
      next_seq <= next_seq + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fill_seq <= next_seq;
    end
    if (line_we) begin
      line_seq[line_idx][line_line] <= fill_seq_now;
    end
    if (commit) begin
      entry_seq[commit_idx]  <= fill_seq_now;
      entry_meta[commit_idx] <= commit_meta;
    end
    if (pin_take) begin
      copy_seq <= entry_seq[pin_idx];
    end
  end

  a_pin_fields :
  assert property (@(posedge clk) disable iff (!rst_n) pin_take |-> pin_meta == entry_meta[pin_idx])
  else $error("copy of entry %0d took the fields of another fill", pin_idx);

  a_copy_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |->
      line_seq[read_idx][read_line] == copy_seq)
  else $error("copy of entry %0d read line %0d of another fill", read_idx, read_line);

  a_copy_lines :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |->
      {1'b0, read_line} < read_lines)
  else $error("copy read line %0d past its %0d lines", read_line, read_lines);

  // Expiry clears an entry in the cycle after its stamp bits come round
  logic [ENTRIES-1:0] expire_vec;
  logic [ENTRIES-1:0] expire_q;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_expire
    assign expire_vec[entry] = valid[entry] && (stamp_top_q == top[entry] + 2'd2) &&
        !(commit && commit_idx == IDX_W'(entry));
  end

  always_ff @(posedge clk) begin
    expire_q <= expire_vec;
  end

  a_expire :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (valid & expire_q & ~commit_vec_q) == '0)
  else $error("entry kept past its expiry");

  // Reachability
  c_hit_copy :
  cover property (@(posedge clk) disable iff (!rst_n) val_take && val_msg.copied);
  c_recheck_fail :
  cover property (@(posedge clk) disable iff (!rst_n) fail_valid);
  c_drop_pin :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_pinned);
  c_drop_port :
  cover property (@(posedge clk) disable iff (!rst_n) alive && bank_lost);
  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit);
  c_flush_fill :
  cover property (@(posedge clk) disable iff (!rst_n) fill_active && cache_flush != '0);
  c_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) expire_vec != '0);
  c_region_wait :
  cover property (@(posedge clk) disable iff (!rst_n) region_valid && !region_ready);
  c_last_is_last :
  cover property (@(posedge clk) disable iff (!rst_n) commit && f0_last &&
      commit_meta.copy_lines == 3'(CACHE_LINES));

endmodule

bind ukv_cache ukv_cache_chk #(
    .ENTRIES(ENTRIES)
) u_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .unit_rst_n(unit_rst_n),
    .hint_valid(hint.valid),
    .copy_valid(copy.valid),
    .copy_ctx(copy.cmd.ctx),
    .region_valid(region.valid),
    .region_ready(region.ready),
    .region_ctx(region.ctx),
    .region_line(region.line),
    .region_data(region.data),
    .val_valid(val.valid),
    .val_ready(val.ready),
    .val_msg(val.msg),
    .fill_valid(fill.valid),
    .stat_fill(evt.stat_inc[STAT_CACHE_FILLS]),
    .stat_drop(evt.stat_inc[STAT_CACHE_FILL_DROPS]),
    .cache_enable(cache_enable),
    .cache_flush(cache_flush),
    .flush_gen(flush_gen),
    .valid(u_entries.valid),
    .pin(u_entries.pin),
    .top(u_entries.top),
    .stamp_top_q(u_entries.stamp_top_q),
    .start(u_entries.start),
    .start_pinned(u_entries.start_pinned),
    .alive(u_entries.alive),
    .bank_lost(u_entries.bank_lost),
    .fill_active(u_entries.fill_active),
    .f0_last(u_entries.f0_last),
    .line_we(u_entries.line_we),
    .line_idx(u_entries.line_idx),
    .line_line(u_entries.line_line),
    .fill_table(u_entries.meta.table_id),
    .fill_gen(u_entries.meta.flush_gen),
    .commit(u_entries.commit),
    .commit_idx(u_entries.commit_idx),
    .commit_meta(u_entries.commit_meta),
    .pin_take(u_copy.c_pass),
    .pin_idx(u_copy.pin_idx),
    .pin_meta(u_copy.c_meta),
    .unpin(u_copy.unpin),
    .unpin_idx(u_copy.unpin_idx),
    .read_valid(u_copy.read_valid),
    .read_idx(u_copy.read_idx),
    .read_line(u_copy.read_tag.line),
    .read_lines(u_copy.read_tag.meta.copy_lines),
    .fail_valid(u_copy.fail_valid),
    .engine_busy (u_copy.queue_count != '0 || u_copy.b_valid || u_copy.c_valid ||
        u_copy.r_valid || u_out.ret_valid || u_out.line_count != '0 || u_out.build_valid ||
        u_out.fail_held || val.valid),
    .r_valid(u_copy.r_valid),
    .r_idx(u_copy.r_idx)
);
