// Conflict entry ownership formal harness

module ukv_ctx_decide_formal
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
(
    input source_e                         source,
    input logic         [       CTX_W-1:0] ctx,
    input ctx_info_t                       info,
    input ctx_ctrl_t                       ctrl,
    input ctx_data_t                       data,
    input logic         [       CTX_W-1:0] next,
    input entry_t                          entry,
    input verdict_t                        verdict,
    input lock_evt_t                       lock_evt,
    input logic         [      ADDR_W-1:0] bucket_addr,
    input logic         [      SPAN_W-1:0] span,
    input logic         [      SPAN_W-1:0] jitter_mask,
    input logic         [ERR_BUDGET_W-1:0] error_budget,
    input logic         [      LFSR_W-1:0] lfsr,
    input logic                            retry_spent,
    input logic                            past_deadline,
    input logic         [     STAMP_W-1:0] deadline,
    input release_rec_t                    release_rec,
    input logic                            release_newer,
    input logic                            group_valid,
    input logic         [       CTX_W-1:0] group_leader,
    input logic                            share_busy,
    input logic                            hinted,
    input logic         [     STAMP_W-1:0] admit_stamp,
    input logic         [ FLUSH_GEN_W-1:0] flush_gen,
    input logic                            gen_moved,
    input logic                            cache_on
);

  update_t update;
  entry_t  entry_after;
  logic    entry_mine;
  logic    cached_phase;
  logic    fill_fits;

  assign cached_phase = ctrl.phase == PH_COPY || ctrl.phase == PH_CACHED;
  assign fill_fits = verdict.value_len != '0 && verdict.value_len <= VALUE_LEN_W'(FILL_VALUE_MAX) &&
      verdict.lines != '0 && verdict.lines <= OBJ_LINES_W'(CACHE_LINES);

  ukv_ctx_decide u_decide (
      .source       (source),
      .ctx          (ctx),
      .info         (info),
      .ctrl         (ctrl),
      .data         (data),
      .next         (next),
      .entry        (entry),
      .verdict      (verdict),
      .lock_evt     (lock_evt),
      .bucket_addr  (bucket_addr),
      .span         (span),
      .jitter_mask  (jitter_mask),
      .error_budget (error_budget),
      .lfsr         (lfsr),
      .retry_spent  (retry_spent),
      .past_deadline(past_deadline),
      .deadline     (deadline),
      .release_rec  (release_rec),
      .release_newer(release_newer),
      .group_valid  (group_valid),
      .group_leader (group_leader),
      .share_busy   (share_busy),
      .hinted       (hinted),
      .admit_stamp  (admit_stamp),
      .flush_gen    (flush_gen),
      .gen_moved    (gen_moved),
      .cache_on     (cache_on),
      .update       (update)
  );

  assign entry_after = update.entry_we ? update.entry : entry;
  assign entry_mine  = entry.flags.owned && entry.fields.owner == ctx;

  // Environment: the invariants that the context table keeps between events, checked there in
  // simulation. An owner is the recorded owner of its entry, owned and handoff exclude each
  // other, only the head of a chain on an unowned entry is woken, a check verdict comes under a
  // held lock or, failed, from a locked GET's first line, and a cached attempt holds no lock,
  // entry or batch role. The decision treats an undefined source code as a wake-up, so the
  // source is held to the defined codes.
  always_comb begin
    assume (source <= SRC_SHARE);
    if (ctrl.owner) begin
      assume (entry_mine);
    end
    assume (!(entry.flags.owned && entry.flags.handoff));
    if (source == SRC_WAKE) begin
      assume (entry.flags.chain && !entry.flags.owned && entry.fields.head == ctx);
    end
    if (source == SRC_VERDICT && verdict.verdict == VD_CHECK_OK) begin
      assume (ctrl.held);
    end
    if (source == SRC_VERDICT && verdict.verdict == VD_CHECK_FAIL) begin
      assume (ctrl.held || (ctrl.phase == PH_LINE0 && ctrl.writer && !info.is_put));
    end
    if (ctrl.phase == PH_COPY || ctrl.phase == PH_CACHED) begin
      assume (!ctrl.held && !ctrl.lock_path && !ctrl.owner && !ctrl.writer && !ctrl.lead &&
              !ctrl.parked && !share_busy);
    end
  end

  // Properties
  always_comb begin
    // An owned entry is never taken over by another context
    if (update.entry_we && update.entry.flags.owned && entry.flags.owned) begin
      assert (update.entry.fields.owner == entry.fields.owner);
    end

    // A context carries the owner flag only while the entry records it as owner
    if (update.ctrl.owner) begin
      assert (entry_after.flags.owned && entry_after.fields.owner == ctx);
    end

    // Ownership never ends on the entry alone
    if (entry_mine && !entry_after.flags.owned) begin
      assert (!update.ctrl.owner);
    end

    // An answer at the lifetime limit gives up the entry and wakes its chain
    if (update.lifetime && update.resp_valid && ctrl.owner) begin
      assert (!entry_after.flags.owned && update.wake == entry.flags.chain);
    end

    // Only a DELETE that holds its lock and passed its check asks for the delete writes
    if (update.lock_valid && update.lock.delete_writes) begin
      assert (update.lock.op == LK_RELEASE && ctrl.held && info.is_delete &&
              source == SRC_VERDICT && verdict.verdict == VD_CHECK_OK);
    end

    // A context woken by the release of a DELETE reads its bucket before any CAS
    if (source == SRC_WAKE && release_rec.deleted) begin
      assert (!(update.lock_valid && update.lock.op == LK_ACQUIRE));
    end

    // A failed check restarts at the bucket read, through LK_RESTART on the locked path and at
    // once without a slot, and never sends a CAS
    if (source == SRC_VERDICT && !past_deadline && verdict.verdict == VD_CHECK_FAIL) begin
      assert (!update.resp_valid);
      if (ctrl.lock_path) begin
        assert (update.lock_valid && update.lock.op == LK_RESTART && !update.rd_valid &&
                update.ctrl.phase == PH_RESTART);
      end else begin
        assert (!update.lock_valid &&
                (update.rd_valid ? update.rd.kind == RD_BUCKET : update.share.park));
      end
    end

    // A copy request is the admission step of a hinted GET that joins no chain, and such a GET
    // always sends one, without a read and outside its batch group
    if (update.copy_valid) begin
      assert (source == SRC_ADMIT && hinted && !info.is_put && info.status == ST_OK &&
              !update.append && !update.rd_valid && !update.resp_valid && !update.lock_valid &&
              !update.share.lead && !update.share.follow && !update.share.hold &&
              update.ctrl.phase == PH_COPY && update.copy.ctx == ctx &&
              update.copy.hash == info.hash && update.copy.table_id == info.table_id);
    end
    if (source == SRC_ADMIT && hinted && !info.is_put && info.status == ST_OK && !update.append)
    begin
      assert (update.copy_valid);
    end

    // The verdict on a copy sends the cached re-read at the verdict's line
    if (source == SRC_VERDICT && !past_deadline && ctrl.phase == PH_COPY &&
        verdict.verdict == VD_OBJECT_OK) begin
      assert (update.rd_valid && update.rd.kind == RD_VERSION && update.rd.meta.cached &&
              update.rd.addr == ADDR_W'({verdict.line_addr, LINE_SHIFT'(0)}) &&
              update.ctrl.phase == PH_CACHED);
    end
    if (update.rd_valid && update.rd.meta.cached) begin
      assert (source == SRC_VERDICT && ctrl.phase == PH_COPY && verdict.verdict == VD_OBJECT_OK);
    end

    // A stale cached attempt reads the bucket at once, and only a failed re-read is charged
    if (source == SRC_VERDICT && !past_deadline && cached_phase && verdict.verdict == VD_STALE)
    begin
      assert (update.rd_valid && update.rd.kind == RD_BUCKET && update.rd.meta.fresh == ctrl.fresh &&
              !update.backoff && update.ctrl.err_count == ctrl.err_count && update.cache_stale &&
              !update.resp_valid && !update.lock_valid);
    end
    if (source == SRC_VERDICT && !past_deadline && ctrl.phase == PH_CACHED &&
        verdict.verdict == VD_STALE_ERR) begin
      assert (!update.backoff && update.cache_stale && !update.lock_valid);
      if (ctrl.err_count < error_budget) begin
        assert (update.rd_valid && update.rd.kind == RD_BUCKET &&
                update.ctrl.err_count == ctrl.err_count + 1'b1 && !update.resp_valid);
      end else begin
        assert (!update.rd_valid && update.resp_valid && update.resp.status == ST_ERROR &&
                update.ctrl.err_seen);
      end
    end

    // A cached hit answers the verdict's version and length without a fill
    if (source == SRC_VERDICT && !past_deadline && ctrl.phase == PH_CACHED &&
        verdict.verdict == VD_HIT && !gen_moved) begin
      assert (update.resp_valid && update.resp.status == ST_OK && update.cache_hit &&
              update.resp.version == verdict.version &&
              update.resp.value_len == verdict.value_len && !update.resp.fill.valid);
    end

    // A cached hit after a flush of its table is stale and reads the bucket at once
    if (source == SRC_VERDICT && !past_deadline && ctrl.phase == PH_CACHED &&
        verdict.verdict == VD_HIT && gen_moved) begin
      assert (update.rd_valid && update.rd.kind == RD_BUCKET && update.cache_stale &&
              !update.cache_hit && !update.resp_valid && !update.backoff);
    end

    // A fill goes only with the OK answer of a clean, uncached GET within the cache's sizes
    if (update.resp.fill.valid) begin
      assert (update.resp_valid && update.resp.status == ST_OK && source == SRC_VERDICT &&
              !past_deadline && verdict.verdict == VD_HIT && verdict.clean &&
              ctrl.phase == PH_VERSION && !ctrl.writer && !info.is_put && fill_fits && cache_on &&
              update.resp.fill.stamp == admit_stamp && update.resp.fill.flush_gen == flush_gen &&
              update.resp.fill.hash == info.hash && update.resp.fill.line_addr == verdict.line_addr &&
              update.resp.fill.slot_lines == verdict.lines);
    end else begin
      assert (update.resp.fill == '0);
    end
  end

  // Reachability
  always_comb begin
    cover (source == SRC_WAKE && update.ctrl.owner);
    cover (source == SRC_LOCK && ctrl.owner && !update.ctrl.owner && update.wake);
    cover (source == SRC_WAKE && update.lifetime && update.wake);
    cover (update.lock_valid && update.lock.delete_writes);
    cover (source == SRC_WAKE && release_rec.deleted && update.ctrl.owner && update.rd_valid);
    cover (source == SRC_VERDICT && verdict.verdict == VD_CHECK_FAIL && !ctrl.held &&
           ctrl.lock_path && update.lock_valid);
    cover (source == SRC_VERDICT && verdict.verdict == VD_CHECK_FAIL && !ctrl.lock_path &&
           update.rd_valid);
    cover (update.copy_valid && info.batch.multi);
    cover (update.rd_valid && update.rd.meta.cached);
    cover (update.cache_hit);
    cover (update.cache_stale && update.rd_valid);
    cover (update.cache_stale && update.resp_valid);
    cover (update.resp.fill.valid);
  end

endmodule
