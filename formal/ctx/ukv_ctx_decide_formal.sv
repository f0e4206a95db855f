// Conflict entry ownership formal harness

module ukv_ctx_decide_formal
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
(
    input source_e                source,
    input logic      [CTX_W-1:0]  ctx,
    input ctx_info_t              info,
    input ctx_ctrl_t              ctrl,
    input ctx_data_t              data,
    input logic      [CTX_W-1:0]  next,
    input entry_t                 entry,
    input verdict_t               verdict,
    input lock_evt_t              lock_evt,
    input logic      [ADDR_W-1:0] bucket_addr,
    input logic      [SPAN_W-1:0] span,
    input logic      [SPAN_W-1:0] jitter_mask,
    input logic      [ERR_BUDGET_W-1:0] error_budget,
    input logic      [LFSR_W-1:0] lfsr,
    input logic                   retry_spent,
    input logic                   past_deadline,
    input logic      [STAMP_W-1:0] deadline,
    input release_rec_t           release_rec,
    input logic                   release_newer,
    input logic                   group_valid,
    input logic      [CTX_W-1:0]  group_leader,
    input logic                   share_busy
);

  update_t update;
  entry_t  entry_after;
  logic    entry_mine;

  ukv_ctx_decide u_decide (
      .source      (source),
      .ctx         (ctx),
      .info        (info),
      .ctrl        (ctrl),
      .data        (data),
      .next        (next),
      .entry       (entry),
      .verdict     (verdict),
      .lock_evt    (lock_evt),
      .bucket_addr (bucket_addr),
      .span        (span),
      .jitter_mask (jitter_mask),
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
      .update       (update)
  );

  assign entry_after = update.entry_we ? update.entry : entry;
  assign entry_mine = entry.flags.owned && entry.fields.owner == ctx;

  // Environment: the invariants that the context table keeps between events, checked there in
  // simulation. An owner is the recorded owner of its entry, owned and handoff exclude each
  // other, only the head of a chain on an unowned entry is woken, and a check verdict comes
  // under a held lock. The decision treats an undefined source code as a wake-up, so the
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
    if (source == SRC_VERDICT && verdict.verdict inside {VD_CHECK_OK, VD_CHECK_FAIL}) begin
      assume (ctrl.held);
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
  end

  // Reachability
  always_comb begin
    cover (source == SRC_WAKE && update.ctrl.owner);
    cover (source == SRC_LOCK && ctrl.owner && !update.ctrl.owner && update.wake);
    cover (source == SRC_WAKE && update.lifetime && update.wake);
    cover (update.lock_valid && update.lock.delete_writes);
    cover (source == SRC_WAKE && release_rec.deleted && update.ctrl.owner && update.rd_valid);
  end

endmodule
