// Context table checker

`ifndef UKV_CTX_LIVE_BOUND
`define UKV_CTX_LIVE_BOUND 32'd16777216
`endif

module ukv_ctx_chk
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
#(
    parameter bit PUT_EN = 1'b1,
    parameter int unsigned LIVE_BOUND = `UKV_CTX_LIVE_BOUND
) (
    input logic clk,
    input logic rst_n,

    // The unit resets its registers from this registered copy of rst_n, a cycle after the port.
    // The state model follows it, so that it clears together with the state it mirrors.
    input logic unit_rst_n,

    // Admission
    input logic                     free_valid,
    input logic   [      CTX_W-1:0] free_ctx,
    input logic                     claim,
    input logic                     admit_valid,
    input logic                     admit_drop,
    input logic   [      CTX_W-1:0] admit_ctx,
    input logic   [    TABLE_W-1:0] admit_table,
    input logic                     admit_is_put,
    input logic                     admit_is_delete,
    input logic                     admit_conditional,
    input logic   [OBJ_LINES_W-1:0] admit_new_lines,
    input logic   [           31:0] admit_request,
    input batch_t                   admit_batch,
    input logic   [      SIG_W-1:0] admit_sig,
    input logic   [     HASH_W-1:0] admit_hash,
    input logic   [    NUM_CTX-1:0] free_map,

    // In-flight count pulses
    input logic               inflight_inc,
    input logic [TABLE_W-1:0] inflight_inc_table,
    input logic               inflight_dec,
    input logic [TABLE_W-1:0] inflight_dec_table,

    // Command paths
    input logic                   rd_valid,
    input logic     [  CTX_W-1:0] rd_ctx,
    input rd_kind_e               rd_kind,
    input logic                   rd_charge,
    input logic                   rd_fresh,
    input logic                   rd_cached,
    input logic                   verdict_valid,
    input logic     [  CTX_W-1:0] verdict_ctx,
    input logic                   lock_cmd_valid,
    input logic     [  CTX_W-1:0] lock_cmd_ctx,
    input lock_op_e               lock_cmd_op,
    input logic     [STAMP_W-1:0] lock_cmd_deadline,
    input logic                   lock_evt_valid,
    input logic     [  CTX_W-1:0] lock_evt_ctx,
    input logic                   resp_valid,
    input logic     [  CTX_W-1:0] resp_ctx,
    input fill_t                  resp_fill,
    input logic                   done_valid,
    input logic     [  CTX_W-1:0] done_ctx,

    // Cache hints and copy requests, and the flush generations of the tables
    input logic                        hint_valid,
    input logic       [     CTX_W-1:0] hint_ctx,
    input logic                        copy_valid,
    input copy_cmd_t                   copy_cmd,
    input table_cfg_t [NUM_TABLES-1:0] tables,

    // Record read responses
    input logic key_rsp_valid,
    input logic reply_rsp_valid,

    // Event buffers
    input logic [NUM_CTX-1:0] pend_admit,
    input logic [NUM_CTX-1:0] pend_verdict,
    input logic [NUM_CTX-1:0] pend_lock,
    input logic [NUM_CTX-1:0] pend_done,
    input logic [NUM_CTX-1:0] pend_expire,
    input logic [NUM_CTX-1:0] pend_wake,
    input logic [NUM_CTX-1:0] pend_share,

    // Pick and arrival queue
    input logic                  pick_take,
    input logic    [  CTX_W-1:0] pick_ctx,
    input source_e               pick_source,
    input logic                  order_valid,
    input logic    [  CTX_W-1:0] order_ctx,
    input logic    [    CTX_W:0] order_count,
    input logic    [NUM_CTX-1:0] order_fallback,
    input logic    [  CTX_W-1:0] order_succ,
    input logic    [  CTX_W-1:0] order_next    [NUM_CTX],

    // Pipeline, of whose update records only some fields are checked
    input logic                       s0_go,
    input logic      [CONFLICT_W-1:0] s0_entry,
    input logic                       s1_valid,
    input logic      [CONFLICT_W-1:0] s1_entry,
    input logic                       s1_writer_fields,
    input logic                       s2_valid,
    input logic      [CONFLICT_W-1:0] s2_entry,
    input logic      [     CTX_W-1:0] s2_ctx,
    input source_e                    s2_source,
    input entry_t                     s2_entry_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_ctrl_t                  s2_ctrl,
    input verdict_t                   s2_verdict,
    input lock_evt_t                  s2_lock,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input update_t                    s2_update,
    input batch_t                     s2_batch,
    input logic                       s2_hinted,
    input logic                       s2_gen_moved,
    input logic                       s2_cache_on,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       s3_valid,
    input logic      [CONFLICT_W-1:0] s3_entry,
    input logic      [     CTX_W-1:0] s3_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    input update_t                    s3_update,
    /* verilator lint_on UNUSEDSIGNAL */

    // Context and conflict state
    input ctx_ctrl_t                    ctrl         [NUM_CTX],
    input logic      [  CONFLICT_W-1:0] ctx_entry    [NUM_CTX],
    input logic      [NUM_CONFLICT-1:0] entry_owned,
    input logic      [NUM_CONFLICT-1:0] entry_handoff,
    input logic      [NUM_CONFLICT-1:0] entry_chain,

    // Backoff wheel
    input logic             wheel_insert,
    input logic [CTX_W-1:0] wheel_ctx,
    input logic             expire_valid,
    input logic [CTX_W-1:0] expire_ctx,

    // Budgets as the decision uses them
    input logic [   ATTEMPT_W-1:0] retry_budget,
    input logic [ERR_BUDGET_W-1:0] error_budget,

    // Lifetime limit
    input logic [STAMP_W-1:0] stamp,
    input logic [       31:0] lifetime,

    // Replays and the follower bookkeeping
    input logic                    replay_valid,
    input logic                    replay_ready,
    input logic      [  CTX_W-1:0] replay_follower,
    input logic      [  CTX_W-1:0] replay_leader,
    input val_meta_t               replay_meta,
    input logic      [        2:0] share_count         [NUM_CTX],
    input logic      [NUM_CTX-1:0] share_busy,
    input logic                    share_taken_q,
    input logic      [  CTX_W-1:0] share_taken_leader_q
);

  // Shadow state
  logic [NUM_CTX-1:0] busy;
  logic [NUM_CTX-1:0] admitted;
  logic [NUM_CTX-1:0] rd_out;
  logic [NUM_CTX-1:0] lock_out;
  logic [NUM_CTX-1:0] resp_out;
  logic [NUM_CTX-1:0] in_wheel;
  logic [31:0] age[NUM_CTX];
  logic [NUM_CONFLICT-1:0] shadow_owned;
  logic [CTX_W-1:0] shadow_owner[NUM_CONFLICT];

  logic [NUM_CTX-1:0] overdue;
  logic [NUM_CTX-1:0] pend_many;
  logic [NUM_CTX-1:0] owner_bad;
  logic [NUM_CTX-1:0] lost;
  logic [7:0] wait_count[NUM_CONFLICT];
  logic [7:0] owner_count[NUM_CONFLICT];
  logic [NUM_CONFLICT-1:0] owners_many;
  logic [NUM_CONFLICT-1:0] chain_bad;
  logic [NUM_CONFLICT-1:0] flags_bad;

  // Attempts of each request: failed optimistic attempts, the largest retry
  // budget in force since admission, locked-path entries and error restarts
  logic [ATTEMPT_W:0] fail_count[NUM_CTX];
  logic [ATTEMPT_W-1:0] budget_seen[NUM_CTX];
  logic [NUM_CTX-1:0] lock_entered;
  logic [NUM_CTX-1:0] acquire_due;
  logic [ERR_BUDGET_W:0] restart_count[NUM_CTX];
  logic [1:0] lock_count[NUM_CTX];

  // Kind of each request, LE_CHANGED decided since its last bucket read, and a
  // wake-up by the release of a DELETE with no bucket read since
  logic [NUM_CTX-1:0] request_delete;
  logic [NUM_CTX-1:0] request_conditional;
  logic [NUM_CTX-1:0] changed_open;
  logic [NUM_CTX-1:0] deleted_open;
  logic s2_changed;

  // Retire records, one line per request when +ukv_ctx_records names a file
  logic [31:0] request_id[NUM_CTX];
  logic [NUM_CTX-1:0] request_put;
  status_e answer_status[NUM_CTX];
  logic [31:0] cycle;
  int records_file;

  logic [ATTEMPT_W-1:0] budget_now;
  logic [ATTEMPT_W-1:0] budget_max;
  logic s2_decides;
  logic s2_failed_attempt;
  logic s2_fallback;
  logic s2_first_acquire;
  logic s2_new_entry;
  logic s2_err_restart;
  logic [ATTEMPT_W:0] fail_next;
  logic [ERR_BUDGET_W:0] restart_next;

  // Deadline of each request, stamp + LIFETIME at admission with the setting
  // of two cycles before, and whether its lifetime has ended it
  logic [STAMP_W-1:0] deadline[NUM_CTX];
  logic [31:0] lifetime_q[2];
  logic [STAMP_W-1:0] stamp_q;
  logic [STAMP_W-1:0] s2_slack;
  logic s2_late;
  logic [NUM_CTX-1:0] lifetime_seen;
  logic [NUM_CTX-1:0] lifetime_done;

  // Lateness of each request's final release when it was decided
  logic [NUM_CTX-1:0] release_late;
  logic s2_final_release;

  // Requests admitted and not yet answered, by table, against the count that
  // the in-flight pulses keep
  logic [NUM_CTX-1:0] unanswered;
  logic [TABLE_W-1:0] ctx_table[NUM_CTX];
  logic [CTX_W:0] inflight_count[NUM_TABLES];
  logic [CTX_W:0] unanswered_count[NUM_TABLES];
  logic [NUM_TABLES-1:0] inflight_bad;

  // Followers of batch leaders: open until the follower takes the line or is released, the
  // leader it names, a release not yet decided, a good first line of its leader, a replay
  // sent, and the batch keys whose last key's admission has not been decided
  logic [NUM_CTX-1:0] follower_open;
  logic [CTX_W-1:0] follower_leader[NUM_CTX];
  logic [NUM_CTX-1:0] follower_released;
  logic [NUM_CTX-1:0] follower_shared;
  logic [NUM_CTX-1:0] follower_replayed;
  logic [NUM_CTX-1:0] batch_waiting;
  logic [NUM_CTX-1:0] batch_last;
  logic [SIG_W-1:0] replay_sig[NUM_CTX];
  logic [3:0] open_count[NUM_CTX];
  logic [NUM_CTX-1:0] open_unbusy;
  logic s2_release;
  logic s2_resume_free;
  logic last_multi;
  logic last_last;
  logic [BATCH_IDX_W-1:0] last_index;

  // Cached attempts: a hint seen since admission, a copy sent, a cached re-read sent, a cached
  // attempt decided, and any command or chain entry since admission. The hash, stamp and
  // registered flush generation of each admission are kept for the copy and the fill.
  logic [NUM_CTX-1:0] hint_seen;
  logic [NUM_CTX-1:0] copy_sent;
  logic [NUM_CTX-1:0] cached_read_sent;
  logic [NUM_CTX-1:0] cache_decided;
  logic [NUM_CTX-1:0] stepped;
  logic [NUM_CTX-1:0] bucket_read_sent;
  logic [HASH_W-1:0] ctx_hash[NUM_CTX];
  logic [STAMP_W-1:0] ctx_stamp[NUM_CTX];
  logic [FLUSH_GEN_W-1:0] ctx_flush_gen[NUM_CTX];
  logic [FLUSH_GEN_W-1:0] flush_gen_q[NUM_TABLES];
  logic s2_cached_phase;
  logic s2_cache_verdict;
  logic s2_stale_err_restart;
  logic s2_restart_left;
  logic s2_get;
  logic s2_fill_due;

  // Classify the decision in S2. A failed optimistic attempt is a retry or
  // the fallback verdict. A request enters the locked path at its fallback
  // (a GET) or at its first acquire (a PUT); the acquire that follows a GET's
  // fallback, at once or at its wake-up, belongs to that entry, and so do the
  // acquires after a restart, which keep the locked path.
  assign budget_now = (retry_budget == '0) ? ATTEMPT_W'(1) : retry_budget;
  assign budget_max = (budget_seen[s2_ctx] > budget_now) ? budget_seen[s2_ctx] : budget_now;
  assign s2_decides = s2_valid && s2_source == SRC_VERDICT;
  assign s2_changed = s2_valid && s2_source == SRC_LOCK && s2_lock.evt == LE_CHANGED;
  assign s2_failed_attempt = (s2_decides &&
      (s2_verdict.verdict == VD_RETRY || s2_verdict.verdict == VD_FALLBACK)) || s2_changed;
  assign s2_fallback = s2_valid && s2_update.locked_path;
  assign s2_first_acquire = s2_valid && s2_update.lock_valid && s2_update.lock.op == LK_ACQUIRE &&
      !s2_ctrl.lock_path && !s2_fallback;
  assign s2_new_entry = s2_fallback || (s2_first_acquire && !acquire_due[s2_ctx]);
  assign s2_release = s2_valid && s2_source == SRC_SHARE && s2_ctrl.phase == PH_SHARE;
  assign s2_resume_free = s2_valid && s2_source == SRC_SHARE && s2_ctrl.phase == PH_RESPOND;
  assign s2_cached_phase = s2_ctrl.phase == PH_COPY || s2_ctrl.phase == PH_CACHED;
  assign s2_cache_verdict = s2_decides && s2_cached_phase && !s2_update.lifetime;
  assign s2_stale_err_restart = s2_cache_verdict && s2_verdict.verdict == VD_STALE_ERR &&
      s2_update.rd_valid;
  assign s2_err_restart = (((s2_decides && s2_verdict.verdict == VD_ERROR) || s2_release) &&
      (s2_update.backoff || (s2_update.lock_valid && s2_update.lock.op == LK_RETRY))) ||
      s2_stale_err_restart;
  assign fail_next = fail_count[s2_ctx] + 1'b1;
  assign restart_next = restart_count[s2_ctx] + 1'b1;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      lock_entered <= '0;
      acquire_due  <= '0;
    end else begin
      // Raise each context's budget to the setting of every cycle. ukv_val decides with the
      // setting a few cycles ahead of S2, so a sample taken in S2 alone misses a budget that was
      // in force for only a cycle or two.
      for (int index = 0; index < NUM_CTX; index++) begin
        if (budget_now > budget_seen[index]) begin
          budget_seen[index] <= budget_now;
        end
      end
      if (admit_valid && !admit_drop) begin
        fail_count[admit_ctx]    <= '0;
        budget_seen[admit_ctx]   <= budget_now;
        lock_entered[admit_ctx]  <= 1'b0;
        lock_count[admit_ctx]    <= '0;
        acquire_due[admit_ctx]   <= 1'b0;
        restart_count[admit_ctx] <= '0;
      end
      if (s2_failed_attempt) begin
        fail_count[s2_ctx] <= (fail_count[s2_ctx] == '1) ? fail_count[s2_ctx] : fail_next;
      end
      if (s2_new_entry) begin
        lock_entered[s2_ctx] <= 1'b1;
        lock_count[s2_ctx]   <= (lock_count[s2_ctx] == '1) ? lock_count[s2_ctx] : lock_count[s2_ctx] + 1'b1;
      end
      if (s2_fallback) begin
        acquire_due[s2_ctx] <= !(s2_update.lock_valid && s2_update.lock.op == LK_ACQUIRE);
      end else if (s2_first_acquire) begin
        acquire_due[s2_ctx] <= 1'b0;
      end
      if (s2_err_restart) begin
        restart_count[s2_ctx] <= (restart_count[s2_ctx] == '1) ? restart_count[s2_ctx] :
            restart_next;
      end
    end
  end

  // Follow the kind of each request, its LE_CHANGED restarts and its wake-ups
  // behind a DELETE up to the next bucket read
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      request_delete      <= '0;
      request_conditional <= '0;
      changed_open        <= '0;
      deleted_open        <= '0;
    end else begin
      if (admit_valid && !admit_drop) begin
        request_delete[admit_ctx]      <= admit_is_delete;
        request_conditional[admit_ctx] <= admit_conditional;
        changed_open[admit_ctx]        <= 1'b0;
        deleted_open[admit_ctx]        <= 1'b0;
      end
      if (s2_changed && s2_update.backoff) begin
        changed_open[s2_ctx] <= 1'b1;
      end
      if (s3_valid && s3_update.wake && s3_update.release_rec.deleted) begin
        deleted_open[s3_update.wake_ctx] <= 1'b1;
      end
      if (rd_valid && rd_kind == RD_BUCKET) begin
        changed_open[rd_ctx] <= 1'b0;
        deleted_open[rd_ctx] <= 1'b0;
      end
    end
  end

  // Open the record file named on the command line
  initial begin
    string path;
    records_file = 0;
    if ($value$plusargs("ukv_ctx_records=%s", path)) begin
      records_file = $fopen(path, "w");
      if (records_file == 0) begin
        $fatal(1, "cannot open the context record file %s", path);
      end
    end
  end

  // Write each request's attempts as its context is freed: cycle since
  // reset, context, request ID, PUT, status, failed attempts, locked-path
  // entries and error restarts. A dropped admission has no record. The
  // file follows rst_n itself, so that nothing is written in reset, when
  // the state can still be random.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      if (admit_valid && !admit_drop) begin
        request_id[admit_ctx]  <= admit_request;
        request_put[admit_ctx] <= admit_is_put;
      end
      if (s3_valid && s3_update.resp_valid) begin
        answer_status[s3_ctx] <= s3_update.resp.status;
      end
      if (s3_valid && s3_update.free && records_file != 0) begin
        $fwrite(records_file, "%0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, s3_ctx,
                request_id[s3_ctx], request_put[s3_ctx], answer_status[s3_ctx], fail_count[s3_ctx],
                lock_count[s3_ctx], restart_count[s3_ctx]);
        $fflush(records_file);
      end
    end
  end

  // Judge a decision in S2 by the stamp of S1 as the lock does, late when
  // deadline - stamp is negative
  assign s2_slack = deadline[s2_ctx] - stamp_q;
  assign s2_late  = s2_slack[STAMP_W-1];

  always_ff @(posedge clk) begin
    stamp_q       <= stamp;
    lifetime_q[0] <= lifetime;
    lifetime_q[1] <= lifetime_q[0];
    if (admit_valid && !admit_drop) begin
      deadline[admit_ctx] <= stamp + lifetime_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      lifetime_seen <= '0;
      lifetime_done <= '0;
    end else begin
      if (admit_valid && !admit_drop) begin
        lifetime_seen[admit_ctx] <= 1'b0;
        lifetime_done[admit_ctx] <= 1'b0;
      end
      if (s3_valid && s3_update.lifetime) begin
        lifetime_seen[s3_ctx] <= 1'b1;
        lifetime_done[s3_ctx] <= s3_update.resp_valid;
      end
    end
  end

  // Record whether each final release was decided past the deadline
  assign s2_final_release = s2_valid && s2_source == SRC_LOCK && s2_lock.evt == LE_RELEASED &&
      s2_ctrl.phase == PH_RELEASE;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      release_late <= '0;
    end else if (s2_valid && s2_update.lock_valid && s2_update.lock.op == LK_RELEASE) begin
      release_late[s2_ctx] <= s2_late;
    end
  end

  // Count requests in flight by table, from the pulses and from the answers. The receive unit
  // counts the keys of a batch, which stands here for its count at their admission.
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      unanswered <= '0;
      for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
        inflight_count[table_index] <= '0;
      end
    end else begin
      if (admit_valid && !admit_drop) begin
        unanswered[admit_ctx] <= 1'b1;
        ctx_table[admit_ctx]  <= admit_table;
      end
      if (resp_valid) begin
        unanswered[resp_ctx] <= 1'b0;
      end
      for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
        inflight_count[table_index] <= inflight_count[table_index] +
            (CTX_W + 1)'(inflight_inc && inflight_inc_table == TABLE_W'(table_index)) +
            (CTX_W + 1)'(admit_valid && !admit_drop && admit_batch.multi &&
                         admit_table == TABLE_W'(table_index)) -
            (CTX_W + 1)'(inflight_dec && inflight_dec_table == TABLE_W'(table_index));
      end
    end
  end

  // The increment lags its admission by one cycle
  always_comb begin
    for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
      unanswered_count[table_index] = '0;
      for (int index = 0; index < NUM_CTX; index++) begin
        if (unanswered[index] && ctx_table[index] == TABLE_W'(table_index)) begin
          unanswered_count[table_index] = unanswered_count[table_index] + 1'b1;
        end
      end
      inflight_bad[table_index] = unanswered_count[table_index] != inflight_count[table_index] +
          (CTX_W + 1)'(inflight_inc && inflight_inc_table == TABLE_W'(table_index));
    end
  end

  // Follow contexts through their lifetime
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      busy         <= '0;
      admitted     <= '0;
      rd_out       <= '0;
      lock_out     <= '0;
      resp_out     <= '0;
      in_wheel     <= '0;
      shadow_owned <= '0;
      for (int index = 0; index < NUM_CTX; index++) begin
        age[index] <= '0;
      end
    end else begin
      if (claim && free_valid) begin
        busy[free_ctx] <= 1'b1;
      end
      if (admit_valid && admit_drop) begin
        busy[admit_ctx] <= 1'b0;
      end
      if (admit_valid && !admit_drop) begin
        admitted[admit_ctx] <= 1'b1;
      end
      if (s3_valid && s3_update.free) begin
        busy[s3_ctx]     <= 1'b0;
        admitted[s3_ctx] <= 1'b0;
      end
      if (rd_valid) begin
        rd_out[rd_ctx] <= 1'b1;
      end
      if (copy_valid) begin
        rd_out[copy_cmd.ctx] <= 1'b1;
      end
      if (replay_valid && replay_ready) begin
        rd_out[replay_follower] <= 1'b1;
      end
      if (verdict_valid) begin
        rd_out[verdict_ctx] <= 1'b0;
      end
      if (lock_cmd_valid && lock_cmd_op != LK_FINISH) begin
        lock_out[lock_cmd_ctx] <= 1'b1;
      end
      if (lock_evt_valid) begin
        lock_out[lock_evt_ctx] <= 1'b0;
      end
      if (resp_valid) begin
        resp_out[resp_ctx] <= 1'b1;
      end
      if (done_valid) begin
        resp_out[done_ctx] <= 1'b0;
      end
      if (wheel_insert) begin
        in_wheel[wheel_ctx] <= 1'b1;
      end
      if (expire_valid) begin
        in_wheel[expire_ctx] <= 1'b0;
      end
      if (s3_valid && s3_update.entry_we) begin
        shadow_owned[s3_entry] <= s3_update.entry.flags.owned;
        shadow_owner[s3_entry] <= s3_update.entry.fields.owner;
      end
      for (int index = 0; index < NUM_CTX; index++) begin
        age[index] <= admitted[index] ? age[index] + 1 : '0;
      end
    end
  end

  // Evaluate the per-context and per-entry invariants
  always_comb begin
    for (int entry = 0; entry < NUM_CONFLICT; entry++) begin
      wait_count[entry]  = '0;
      owner_count[entry] = '0;
    end
    for (int index = 0; index < NUM_CTX; index++) begin
      logic [CONFLICT_W-1:0] entry;
      entry = ctx_entry[index];
      overdue[index] = age[index] >= LIVE_BOUND;
      pend_many[index] = !$onehot0(
          {
            pend_admit[index],
            pend_verdict[index],
            pend_lock[index],
            pend_done[index],
            pend_expire[index],
            pend_wake[index],
            pend_share[index]
          }
      );
      owner_bad[index] = ctrl[index].owner &&
          !(shadow_owned[entry] && shadow_owner[entry] == CTX_W'(index));
      lost[index] =
          !$onehot({busy[index], free_map[index], free_valid && free_ctx == CTX_W'(index)});
      if (ctrl[index].phase == PH_WAIT) begin
        wait_count[entry] = wait_count[entry] + 1'b1;
      end
      if (ctrl[index].owner) begin
        owner_count[entry] = owner_count[entry] + 1'b1;
      end
    end
    for (int entry = 0; entry < NUM_CONFLICT; entry++) begin
      owners_many[entry] = owner_count[entry] > 8'd1;
      chain_bad[entry] = (wait_count[entry] != '0) != entry_chain[entry];
      flags_bad[entry] = (entry_chain[entry] && !(entry_owned[entry] || entry_handoff[entry])) ||
          (entry_owned[entry] && entry_handoff[entry]) ||
          (entry_owned[entry] != shadow_owned[entry]);
    end
  end

  // Offer and free
  a_claim_offered :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> free_valid)
  else $error("claim without an offered context");

  a_offer_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !busy[free_ctx])
  else $error("free list offers busy context %0d", free_ctx);

  a_admit_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_valid |-> busy[admit_ctx] && !admitted[admit_ctx])
  else $error("admission of context %0d that was not claimed", admit_ctx);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.free |-> busy[s3_ctx] && !free_map[s3_ctx])
  else $error("context %0d freed twice", s3_ctx);

  a_no_lost_context :
  assert property (@(posedge clk) disable iff (!rst_n) lost == '0)
  else $error("context neither busy nor free: %h", lost);

  a_live :
  assert property (@(posedge clk) disable iff (!rst_n) overdue == '0)
  else $error("context not freed within %0d cycles: %h", LIVE_BOUND, overdue);

  a_inflight_balance :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_bad == '0)
  else
    $error("in-flight count differs from the requests not yet answered in tables %b", inflight_bad);

  // One command per context per path
  a_rd_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> !rd_out[rd_ctx] && !lock_out[rd_ctx] && !resp_out[rd_ctx] && admitted[rd_ctx])
  else $error("second command for context %0d (read)", rd_ctx);

  a_lock_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_cmd_valid |-> !rd_out[lock_cmd_ctx] && !lock_out[lock_cmd_ctx] &&
          !resp_out[lock_cmd_ctx] && admitted[lock_cmd_ctx])
  else $error("second command for context %0d (lock)", lock_cmd_ctx);

  a_resp_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid |-> !rd_out[resp_ctx] && !lock_out[resp_ctx] && !resp_out[resp_ctx] &&
          admitted[resp_ctx])
  else $error("second command for context %0d (response)", resp_ctx);

  a_verdict_expected :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> rd_out[verdict_ctx])
  else $error("verdict for context %0d without a read", verdict_ctx);

  a_lock_evt_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lock_evt_valid |-> lock_out[lock_evt_ctx])
  else $error("lock event for context %0d without a command", lock_evt_ctx);

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> resp_out[done_ctx])
  else $error("response done for context %0d without a response", done_ctx);

  a_pending_single :
  assert property (@(posedge clk) disable iff (!rst_n) pend_many == '0)
  else $error("context with two pending events: %h", pend_many);

  // Arrival queue
  logic [CTX_W:0] order_pending;

  assign order_pending = (CTX_W + 1)'($countones(pend_admit | order_fallback));

  a_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) order_count == order_pending)
  else
    $error(
        "arrival queue holds %0d contexts, %0d admissions and fallbacks pending",
        order_count,
        order_pending
    );

  a_order_fallback :
  assert property (@(posedge clk) disable iff (!rst_n) (order_fallback & ~pend_verdict) == '0)
  else $error("queued fallback without a pending verdict: %h", order_fallback & ~pend_verdict);

  a_order_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_valid |-> pend_admit[order_ctx] || order_fallback[order_ctx])
  else $error("arrival queue head %0d has no pending admission or fallback", order_ctx);

  a_order_succ :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_count > (CTX_W + 1)'(1) |-> order_succ == order_next[order_ctx])
  else
    $error(
        "arrival queue successor %0d, head %0d links to %0d",
        order_succ,
        order_ctx,
        order_next[order_ctx]
    );

  a_order_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_take && order_valid &&
          (pick_source == SRC_ADMIT || (pick_source == SRC_VERDICT && order_fallback[pick_ctx])) |->
          pick_ctx == order_ctx)
  else $error("context %0d taken ahead of the arrival queue head %0d", pick_ctx, order_ctx);

  // Interlock
  a_interlock_s0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s0_go |-> !(s1_valid && s1_entry == s0_entry) && !(s2_valid && s2_entry == s0_entry) &&
          !(s3_valid && s3_entry == s0_entry))
  else $error("event leaves S0 on entry %0d still in the pipeline", s0_entry);

  a_interlock_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s1_valid && s2_valid && s1_entry == s2_entry) &&
      !(s1_valid && s3_valid && s1_entry == s3_entry) &&
      !(s2_valid && s3_valid && s2_entry == s3_entry))
  else $error("two events on one conflict entry in S1 to S3");

  // Conflict entries and chains
  a_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.entry_we && s3_update.entry.flags.owned && shadow_owned[s3_entry]
      |-> s3_update.entry.fields.owner == shadow_owner[s3_entry])
  else $error("entry %0d taken over while owned", s3_entry);

  a_one_owner_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) owners_many == '0)
  else $error("two contexts own one conflict entry: %h", owners_many);

  // Each decision keeps the owner of an owned entry and moves the owner flag with the entry
  a_decide_no_takeover :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.entry_we && s2_update.entry.flags.owned && s2_entry_data.flags.owned
      |-> s2_update.entry.fields.owner == s2_entry_data.fields.owner)
  else $error("decision hands owned entry %0d to context %0d", s2_entry, s2_ctx);

  a_decide_owner_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.ctrl.owner |->
      (s2_update.entry_we ? s2_update.entry.flags.owned && s2_update.entry.fields.owner == s2_ctx
                          : s2_entry_data.flags.owned && s2_entry_data.fields.owner == s2_ctx))
  else $error("context %0d keeps the owner flag without owning entry %0d", s2_ctx, s2_entry);

  a_decide_owner_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.entry_we && s2_entry_data.flags.owned &&
      s2_entry_data.fields.owner == s2_ctx && !s2_update.entry.flags.owned |-> !s2_update.ctrl.owner)
  else $error("entry %0d freed while context %0d keeps the owner flag", s2_entry, s2_ctx);

  a_owner_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) owner_bad == '0)
  else $error("owner flag without matching entry: %h", owner_bad);

  a_entry_flags :
  assert property (@(posedge clk) disable iff (!rst_n) flags_bad == '0)
  else $error("inconsistent entry flags: %h", flags_bad);

  a_chain_waiters :
  assert property (@(posedge clk) disable iff (!rst_n) chain_bad == '0)
  else $error("chain flag disagrees with waiting contexts: %h", chain_bad);

  a_wake_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_source == SRC_WAKE |-> s2_entry_data.flags.chain &&
          !s2_entry_data.flags.owned && s2_entry_data.fields.head == s2_ctx &&
          ctrl[s2_ctx].phase == PH_WAIT)
  else $error("wake-up of context %0d that is not the chain head", s2_ctx);

  a_append_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.append && s2_entry_data.flags.chain |->
          ctrl[s2_entry_data.fields.tail].phase == PH_WAIT &&
          ctx_entry[s2_entry_data.fields.tail] == s2_entry)
  else $error("append behind a tail that is not waiting on entry %0d", s2_entry);

  // Attempts and error restarts
  a_retry_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_failed_attempt |-> fail_next <= {1'b0, budget_max})
  else
    $error(
        "context %0d fails optimistic attempt %0d beyond the retry budget %0d",
        s2_ctx,
        fail_next,
        budget_max
    );

  a_locked_path_once :
  assert property (@(posedge clk) disable iff (!rst_n) s2_new_entry |-> !lock_entered[s2_ctx])
  else $error("context %0d enters the locked path a second time", s2_ctx);

  a_error_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_err_restart |-> restart_next <= {1'b0, error_budget})
  else
    $error(
        "context %0d makes error restart %0d beyond the error budget %0d",
        s2_ctx,
        restart_next,
        error_budget
    );

  a_error_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && !(s2_source inside {SRC_ADMIT, SRC_DONE}) && !s2_resume_free |->
          {1'b0, s2_update.ctrl.err_count} == restart_count[s2_ctx] + (ERR_BUDGET_W + 1)'(s2_err_restart))
  else
    $error(
        "context %0d counts %0d error restarts, the checker %0d",
        s2_ctx,
        s2_update.ctrl.err_count,
        restart_count[s2_ctx]
    );

  a_retry_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.lock_valid && s2_update.lock.op == LK_RETRY |->
          s2_ctrl.held && s2_source == SRC_VERDICT && s2_verdict.verdict == VD_ERROR)
  else $error("LK_RETRY of context %0d without a held lock and a failed read", s2_ctx);

  // Lifetime limit
  a_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_cmd_valid |-> lock_cmd_deadline == deadline[lock_cmd_ctx])
  else
    $error(
        "lock command of context %0d with deadline %h, admitted with %h",
        lock_cmd_ctx,
        lock_cmd_deadline,
        deadline[lock_cmd_ctx]
    );

  a_lifetime_no_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.lock_valid && s2_update.lock.op == LK_ACQUIRE |-> !s2_late)
  else $error("LK_ACQUIRE of context %0d past its deadline", s2_ctx);

  a_lifetime_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.rd_valid && s2_source != SRC_ADMIT |-> !s2_late)
  else $error("read of context %0d past its deadline", s2_ctx);

  a_lifetime_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_late && (s2_source inside {SRC_VERDICT, SRC_EXPIRY, SRC_WAKE} ||
          (s2_source == SRC_SHARE && !s2_resume_free)) |-> s2_update.lifetime)
  else $error("context %0d past its deadline takes another step", s2_ctx);

  a_lifetime_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && lifetime_seen[s2_ctx] && s2_source != SRC_DONE && !s2_resume_free |->
          s2_update.lifetime && s2_update.resp_valid && !s2_update.rd_valid &&
          !(s2_update.lock_valid && s2_update.lock.op != LK_FINISH) && !s2_update.backoff)
  else $error("context %0d released for its lifetime does not answer ERROR next", s2_ctx);

  a_lifetime_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_valid && lifetime_done[rd_ctx]) && !(lock_cmd_valid && lifetime_done[lock_cmd_ctx]) &&
      !(resp_valid && lifetime_done[resp_ctx]))
  else $error("command of a context after its lifetime ERROR");

  a_lifetime_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.lifetime && s3_update.resp_valid |-> s3_update.resp.status == ST_ERROR)
  else $error("context %0d answers its lifetime with status %0d", s3_ctx, s3_update.resp.status);

  // A final release decided in time answers its own status, even past the deadline
  a_lifetime_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_final_release |-> s2_update.resp_valid && s2_update.lifetime == release_late[s2_ctx] &&
          (release_late[s2_ctx] || s2_update.resp.status == s2_ctrl.final_status))
  else
    $error(
        "context %0d ends its release with status %0d, lifetime %0d",
        s2_ctx,
        s2_update.resp.status,
        s2_update.lifetime
    );

  // A failed attempt, the PUT's BUSY and a mismatch come from an unlocked read,
  // and a check from a read under the lock. A locked GET's first line before the
  // lock may fail the check as well, when its object is not live.
  a_retry_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_decides && s2_verdict.verdict inside {VD_RETRY, VD_BUSY, VD_MISMATCH} |-> !s2_ctrl.held)
  else $error("verdict %0d for context %0d under a held lock", s2_verdict.verdict, s2_ctx);

  a_check_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_decides && s2_verdict.verdict inside {VD_CHECK_OK, VD_CHECK_FAIL} |-> s2_ctrl.held ||
          (s2_verdict.verdict == VD_CHECK_FAIL && s2_ctrl.phase == PH_LINE0 && s2_ctrl.writer &&
           s2_get))
  else $error("check verdict %0d for context %0d without a held lock", s2_verdict.verdict, s2_ctx);

  // DELETE and conditional requests
  // Keep writer fields out of the build without PUT
  // Admission answers a PUT or DELETE there, so no event may read the fields of one.
  // Build the check only there, because with PUT its antecedent could never hold.
  if (!PUT_EN) begin : g_no_put
    a_no_put_fields :
    assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> !s1_writer_fields)
    else $error("ukv_ctx: PUT, DELETE or condition fields in an event of a build without PUT");
  end

  a_delete_no_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_valid && !admit_drop && admit_is_delete |-> admit_new_lines == '0 && !admit_is_put)
  else $error("DELETE admitted to context %0d with %0d new lines", admit_ctx, admit_new_lines);

  a_delete_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.lock_valid && s2_update.lock.delete_writes |->
          s2_update.lock.op == LK_RELEASE && s2_ctrl.held && request_delete[s2_ctx] &&
          s2_decides && s2_verdict.verdict == VD_CHECK_OK)
  else $error("delete writes asked by context %0d without a checked DELETE lock", s2_ctx);

  a_delete_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_decides && s2_verdict.verdict == VD_CHECK_OK && request_delete[s2_ctx] &&
          !s2_update.lifetime |-> s2_update.lock_valid && s2_update.lock.delete_writes)
  else $error("DELETE of context %0d released without its writes", s2_ctx);

  a_deleted_no_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_cmd_valid && lock_cmd_op == LK_ACQUIRE |-> !deleted_open[lock_cmd_ctx])
  else $error("context %0d woken by a DELETE sends LK_ACQUIRE before a bucket read", lock_cmd_ctx);

  a_mismatch_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.resp_valid && s3_update.resp.status == ST_MISMATCH |->
          !s3_update.resp.version[0])
  else $error("context %0d answers a mismatch with odd version %h", s3_ctx, s3_update.resp.version);

  a_version_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.resp_valid && !(s3_update.resp.status inside {ST_OK, ST_MISMATCH}) |->
          s3_update.resp.version == '0)
  else $error("context %0d answers status %0d with a version", s3_ctx, s3_update.resp.status);

  // The verdict payload still holds the VD_OBJECT_OK of the acquire, whose
  // attempt count an LE_CHANGED takes
  a_changed_acquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_changed |-> s2_ctrl.phase == PH_ACQUIRE && request_conditional[s2_ctx] &&
          s2_verdict.verdict == VD_OBJECT_OK)
  else $error("LE_CHANGED for context %0d that is not a conditional acquire", s2_ctx);

  a_charge_after_changed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_charge |-> rd_kind == RD_BUCKET && changed_open[rd_ctx])
  else $error("charged read of context %0d without an LE_CHANGED", rd_ctx);

  a_changed_charges :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_kind == RD_BUCKET && changed_open[rd_ctx] |-> rd_charge)
  else $error("bucket read of context %0d after LE_CHANGED without the charge", rd_ctx);

  // Backoff wheel
  a_wheel_single :
  assert property (@(posedge clk) disable iff (!rst_n) wheel_insert |-> !in_wheel[wheel_ctx])
  else $error("context %0d inserted twice into the wheel", wheel_ctx);

  a_wheel_expire :
  assert property (@(posedge clk) disable iff (!rst_n) expire_valid |-> in_wheel[expire_ctx])
  else $error("expiry of context %0d that is not waiting", expire_ctx);

  // Quiet outputs in every cycle of reset and in the first cycle after it. The free offer may
  // still stand in the first cycle of reset, when ukv_rx holds the port ready low itself.
  logic outputs_quiet;

  assign outputs_quiet = !rd_valid && !lock_cmd_valid && !resp_valid && !copy_valid &&
      !replay_valid && !key_rsp_valid && !reply_rsp_valid;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> outputs_quiet ##1 outputs_quiet)
  else $error("output valid during or right after reset");

  // Check the offer from the second reset cycle that the registers see, because the reset copy
  // is unknown until the first one
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  a_reset_no_offer :
  assert property (@(posedge clk) reset_seen && !rst_n |=> !free_valid)
  else $error("free context offered in reset or right after it");

  // Follow every batch follower from its admission to its line or its release
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      follower_open     <= '0;
      follower_released <= '0;
      follower_shared   <= '0;
      follower_replayed <= '0;
      batch_waiting     <= '0;
      batch_last        <= '0;
    end else begin
      if (s2_valid && s2_source == SRC_ADMIT) begin
        if (batch_last[s2_ctx]) begin
          batch_waiting <= '0;
        end
        if (s2_update.append || s2_update.resp_valid || s2_update.copy_valid) begin
          batch_waiting[s2_ctx] <= 1'b0;
        end
      end
      if (admit_valid && !admit_drop) begin
        batch_waiting[admit_ctx] <= admit_batch.multi && !admit_batch.last;
        batch_last[admit_ctx]    <= admit_batch.multi && admit_batch.last;
        replay_sig[admit_ctx]    <= admit_sig;
      end
      if (s3_valid && s3_update.share.follow) begin
        follower_open[s3_ctx]     <= 1'b1;
        follower_released[s3_ctx] <= 1'b0;
        follower_shared[s3_ctx]   <= 1'b0;
        follower_replayed[s3_ctx] <= 1'b0;
        follower_leader[s3_ctx]   <= s3_update.share.leader;
      end
      if (s3_valid && s3_update.share.first) begin
        for (int index = 0; index < NUM_CTX; index++) begin
          if (follower_open[index] && follower_leader[index] == s3_ctx && !follower_released[index]
              && !follower_shared[index]) begin
            if (s3_update.share.good) begin
              follower_shared[index] <= 1'b1;
            end else begin
              follower_released[index] <= 1'b1;
            end
          end
        end
      end
      if (replay_valid && replay_ready) begin
        follower_replayed[replay_follower] <= 1'b1;
      end
      if (s3_valid && s3_update.share.taken) begin
        follower_open[s3_ctx] <= 1'b0;
      end
      if (s2_release) begin
        follower_open[s2_ctx]     <= 1'b0;
        follower_released[s2_ctx] <= 1'b0;
      end
    end
  end

  // Count the open followers of each leader that have not been released
  always_comb begin
    for (int leader = 0; leader < NUM_CTX; leader++) begin
      open_count[leader] = '0;
    end
    for (int index = 0; index < NUM_CTX; index++) begin
      if (follower_open[index] && !follower_released[index]) begin
        open_count[follower_leader[index]] = open_count[follower_leader[index]] + 1'b1;
      end
    end
    for (int leader = 0; leader < NUM_CTX; leader++) begin
      open_unbusy[leader] = (open_count[leader] != '0) && !share_busy[leader];
    end
  end

  a_share_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.share.follow |-> share_count[s3_update.share.leader] != 3'd7)
  else $error("leader %0d takes an eighth follower", s3_update.share.leader);

  a_share_count_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_taken_q |-> share_count[share_taken_leader_q] != '0)
  else $error("follower count of leader %0d taken below zero", share_taken_leader_q);

  a_share_busy :
  assert property (@(posedge clk) disable iff (!rst_n) open_unbusy == '0)
  else $error("leaders not busy with a follower waiting: %h", open_unbusy);

  a_leader_free_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.free |-> open_count[s3_ctx] == '0)
  else $error("leader %0d freed while %0d followers wait", s3_ctx, open_count[s3_ctx]);

  a_follower_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.share.taken |->
          follower_open[s3_ctx] && follower_shared[s3_ctx] && follower_replayed[s3_ctx])
  else $error("follower %0d takes a line it was not replayed", s3_ctx);

  a_follower_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_release |-> follower_open[s2_ctx] && follower_released[s2_ctx])
  else $error("follower %0d released without its leader's release", s2_ctx);

  a_follower_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.free |-> !follower_open[s3_ctx])
  else $error("follower %0d freed before it took a line or was released", s3_ctx);

  a_replay_follower :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid |-> follower_open[replay_follower] && follower_shared[replay_follower] &&
          (follower_replayed[replay_follower] == 1'b0) &&
          follower_leader[replay_follower] == replay_leader)
  else
    $error(
        "replay for context %0d, which does not wait for the line of %0d",
        replay_follower,
        replay_leader
    );

  a_replay_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid |-> replay_meta.fresh && !replay_meta.locked && !replay_meta.is_put &&
          !replay_meta.charge && replay_meta.sig == replay_sig[replay_follower])
  else $error("replay for context %0d with the wrong meta", replay_follower);

  a_replay_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid && !replay_ready |=> replay_valid && $stable(
      replay_follower
  ) && $stable(
      replay_leader
  ) && $stable(
      replay_meta
  ))
  else $error("replay for context %0d withdrawn or changed before it was taken", replay_follower);

  // Keep the last admission's place in its batch
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      last_multi <= 1'b0;
      last_last  <= 1'b0;
      last_index <= '0;
    end else if (admit_valid && !admit_drop) begin
      last_multi <= admit_batch.multi;
      last_last  <= admit_batch.last;
      last_index <= admit_batch.index;
    end
  end

  a_batch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_valid && !admit_drop |->
          ((admit_batch.multi && admit_batch.index != '0) ?
              (last_multi && !last_last && last_index + 1'b1 == admit_batch.index &&
               admit_batch.group <= admit_batch.index) :
              (!last_multi || last_last)))
  else $error("admission to context %0d breaks the index order of a batch", admit_ctx);

  a_batch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_valid && rd_kind == RD_BUCKET && batch_waiting[rd_ctx]) &&
      !(replay_valid && batch_waiting[replay_follower]))
  else $error("bucket read or replay of a batch key before the batch's last admission");

  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) replay_valid && replay_ready);
  c_replay_stall :
  cover property (@(posedge clk) disable iff (!rst_n) replay_valid && !replay_ready);
  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) s2_release);
  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) s3_valid && s3_update.share.park);

  // Cover leaders by their followers on the first bucket line
  c_leader_one :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_update.share.first &&
      s2_update.share.good && share_count[s2_ctx] == 3'd1);
  c_leader_seven :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_update.share.first &&
      s2_update.share.good && share_count[s2_ctx] == 3'd7);
  c_leader_no_candidate :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_update.share.first &&
      s2_update.share.good && s2_verdict.verdict == VD_NOT_FOUND && share_count[s2_ctx] != '0);
  c_release_failed_read :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_update.share.first &&
      !s2_update.share.good && s2_verdict.verdict == VD_ERROR && share_count[s2_ctx] != '0);
  c_batch_chained :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_source == SRC_ADMIT &&
      s2_batch.multi && s2_update.append);

  c_wake :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_source == SRC_WAKE);
  c_append :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_update.append);
  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) s1_valid && !s0_go);
  c_expire_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      expire_valid ##1 expire_valid ##1 expire_valid);
  c_err_restart :
  cover property (@(posedge clk) disable iff (!rst_n) s2_err_restart);

  // ERROR decided by a failed read with no error restart left
  c_err_budget_spent :
  cover property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.resp_valid && s3_update.resp.status == ST_ERROR &&
      s3_update.ctrl.err_seen && !s3_update.lifetime);
  c_lock_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.lock_valid && s2_update.lock.op == LK_RETRY);
  c_lifetime :
  cover property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.lifetime && s3_update.resp_valid);
  c_release_in_time :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_final_release && s2_late && !release_late[s2_ctx]);
  c_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_decides && s2_verdict.verdict == VD_MISMATCH && s2_update.resp_valid);
  c_changed_restart :
  cover property (@(posedge clk) disable iff (!rst_n) s2_changed && s2_update.backoff);
  c_changed_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_changed && s2_update.resp_valid && s2_update.resp.status == ST_BUSY);
  c_delete_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_decides && s2_verdict.verdict == VD_CHECK_OK && request_delete[s2_ctx]);
  c_delete_not_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_decides && s2_verdict.verdict == VD_CHECK_FAIL && request_delete[s2_ctx]);
  c_deleted_wake :
  cover property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_kind == RD_BUCKET && deleted_open[rd_ctx] && !request_delete[rd_ctx]);

  // Follow the cached attempt of each request
  assign s2_restart_left = s2_ctrl.err_count < error_budget;
  assign s2_get = !request_put[s2_ctx] && !request_delete[s2_ctx];
  assign s2_fill_due = s2_decides && !s2_update.lifetime && s2_verdict.verdict == VD_HIT &&
      s2_verdict.clean && s2_ctrl.phase == PH_VERSION && s2_get && !s2_ctrl.writer &&
      s2_verdict.value_len != '0 && s2_verdict.value_len <= VALUE_LEN_W'(FILL_VALUE_MAX) &&
      s2_verdict.lines != '0 && s2_verdict.lines <= OBJ_LINES_W'(CACHE_LINES) && s2_cache_on;

  always_ff @(posedge clk) begin
    for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
      flush_gen_q[table_index] <= tables[table_index].flush_gen;
    end
    if (admit_valid && !admit_drop) begin
      ctx_hash[admit_ctx]      <= admit_hash;
      ctx_stamp[admit_ctx]     <= stamp;
      ctx_flush_gen[admit_ctx] <= flush_gen_q[admit_table];
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      hint_seen        <= '0;
      copy_sent        <= '0;
      cached_read_sent <= '0;
      cache_decided    <= '0;
      stepped          <= '0;
      bucket_read_sent <= '0;
    end else begin
      if (admit_valid && !admit_drop) begin
        hint_seen[admit_ctx]        <= 1'b0;
        copy_sent[admit_ctx]        <= 1'b0;
        cached_read_sent[admit_ctx] <= 1'b0;
        cache_decided[admit_ctx]    <= 1'b0;
        stepped[admit_ctx]          <= 1'b0;
        bucket_read_sent[admit_ctx] <= 1'b0;
      end
      if (hint_valid) begin
        hint_seen[hint_ctx] <= 1'b1;
      end
      if (copy_valid) begin
        copy_sent[copy_cmd.ctx] <= 1'b1;
        stepped[copy_cmd.ctx]   <= 1'b1;
      end
      if (rd_valid) begin
        stepped[rd_ctx] <= 1'b1;
        if (rd_kind == RD_BUCKET) begin
          bucket_read_sent[rd_ctx] <= 1'b1;
        end
        if (rd_cached) begin
          cached_read_sent[rd_ctx] <= 1'b1;
        end
      end
      if (lock_cmd_valid) begin
        stepped[lock_cmd_ctx] <= 1'b1;
      end
      if (resp_valid) begin
        stepped[resp_ctx] <= 1'b1;
      end
      if (s3_valid && s3_update.append) begin
        stepped[s3_ctx] <= 1'b1;
      end
      if (s2_valid && (s2_update.cache_hit || s2_update.cache_stale)) begin
        cache_decided[s2_ctx] <= 1'b1;
      end
    end
  end

  // The hint of an admission comes in the next cycle
  // A cached attempt holds no lock, conflict entry or batch role
  logic [NUM_CTX-1:0] cached_bad;

  always_comb begin
    for (int index = 0; index < NUM_CTX; index++) begin
      cached_bad[index] = (ctrl[index].phase inside {PH_COPY, PH_CACHED}) &&
          (ctrl[index].held || ctrl[index].lock_path || ctrl[index].owner || ctrl[index].writer ||
           ctrl[index].lead || ctrl[index].parked || share_busy[index] || !copy_sent[index]);
    end
  end

  a_cached_plain :
  assert property (@(posedge clk) disable iff (!rst_n) cached_bad == '0)
  else $error("cached attempt with a lock, entry or batch role: %h", cached_bad);

  a_hint_timing :
  assert property (@(posedge clk) disable iff (!rst_n) hint_valid |-> $past(
      admit_valid && !admit_drop
  ) && $past(
      admit_ctx
  ) == hint_ctx)
  else $error("hint for context %0d without its admission in the cycle before", hint_ctx);

  // A copy is the first step of a hinted GET, once per request, with no command out
  a_copy_once :
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid |-> !copy_sent[copy_cmd.ctx])
  else $error("second copy request for context %0d", copy_cmd.ctx);

  a_copy_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid |-> admitted[copy_cmd.ctx] && hint_seen[copy_cmd.ctx] && !stepped[copy_cmd.ctx] &&
          !request_put[copy_cmd.ctx] && !request_delete[copy_cmd.ctx] && !rd_out[copy_cmd.ctx] &&
          !lock_out[copy_cmd.ctx] && !resp_out[copy_cmd.ctx])
  else
    $error("copy request of context %0d that is not the first step of a hinted GET", copy_cmd.ctx);

  a_copy_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid |-> copy_cmd.table_id == ctx_table[copy_cmd.ctx] &&
          copy_cmd.hash == ctx_hash[copy_cmd.ctx])
  else $error("copy request of context %0d names another table or hash", copy_cmd.ctx);

  a_copy_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.copy_valid |-> s2_source == SRC_ADMIT && !s2_update.append &&
          !s2_update.rd_valid && !s2_update.resp_valid && s2_update.ctrl.phase == PH_COPY)
  else $error("copy request of context %0d outside its admission", s2_ctx);

  // Every hinted GET that waits in no chain and answers nothing at admission uses its hint, so
  // the admission decision sees the hint however soon it is decided
  a_hint_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_source == SRC_ADMIT && hint_seen[s2_ctx] && s2_get &&
          !s2_update.append && !s2_update.resp_valid |-> s2_update.copy_valid)
  else $error("hinted GET of context %0d admitted without its copy", s2_ctx);

  a_hint_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_source == SRC_ADMIT |-> s2_hinted == hint_seen[s2_ctx])
  else $error("admission of context %0d decided with hint %0d", s2_ctx, s2_hinted);

  a_hint_not_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_source == SRC_ADMIT && (s2_update.share.lead || s2_update.share.follow ||
          s2_update.share.hold) |-> !hint_seen[s2_ctx] && !s2_update.copy_valid)
  else $error("hinted batch key of context %0d leads or follows its group", s2_ctx);

  // Verdicts of a cached attempt
  a_cache_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_decides && s2_cached_phase |->
          (s2_ctrl.phase == PH_COPY) ? s2_verdict.verdict inside {VD_OBJECT_OK, VD_STALE} :
                                       s2_verdict.verdict inside {VD_HIT, VD_STALE, VD_STALE_ERR})
  else $error("verdict %0d for context %0d in a cached attempt", s2_verdict.verdict, s2_ctx);

  a_cached_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_cached |-> rd_kind == RD_VERSION && copy_sent[rd_ctx] &&
          !cached_read_sent[rd_ctx] && !cache_decided[rd_ctx])
  else $error("cached version re-read of context %0d without its copy", rd_ctx);

  a_cached_read_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_cache_verdict && s2_ctrl.phase == PH_COPY && s2_verdict.verdict == VD_OBJECT_OK |->
          s2_update.rd_valid && s2_update.rd.kind == RD_VERSION && s2_update.rd.meta.cached &&
          s2_update.rd.addr == ADDR_W'({s2_verdict.line_addr, LINE_SHIFT'(0)}) &&
          !s2_update.cache_hit && !s2_update.cache_stale)
  else $error("copy of context %0d not followed by its cached re-read", s2_ctx);

  a_cache_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && (s2_update.cache_hit || s2_update.cache_stale) |->
          s2_cache_verdict && !cache_decided[s2_ctx] && copy_sent[s2_ctx] &&
          !(s2_update.cache_hit && s2_update.cache_stale))
  else $error("context %0d decides a second cached attempt", s2_ctx);

  // A stale copy reads the bucket fresh at once, without backoff or a failed attempt
  a_stale_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_cache_verdict && s2_verdict.verdict == VD_STALE |-> s2_update.cache_stale &&
          s2_update.rd_valid && s2_update.rd.kind == RD_BUCKET && s2_update.rd.meta.fresh &&
          !s2_update.rd.meta.charge && !s2_update.rd.meta.cached && !s2_update.backoff &&
          s2_update.ctrl.err_count == s2_ctrl.err_count && !s2_update.resp_valid)
  else $error("stale copy of context %0d does not read its bucket fresh at once", s2_ctx);

  // A failed cached re-read is charged one error restart
  a_stale_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_cache_verdict && s2_verdict.verdict == VD_STALE_ERR |-> s2_update.cache_stale &&
          !s2_update.backoff && (s2_restart_left ?
              (s2_update.rd_valid && s2_update.rd.kind == RD_BUCKET && s2_update.rd.meta.fresh &&
               !s2_update.resp_valid) :
              (!s2_update.rd_valid && s2_update.resp_valid &&
               s2_update.resp.status == ST_ERROR && s2_update.ctrl.err_seen)))
  else $error("failed cached re-read of context %0d decided wrongly", s2_ctx);

  a_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_kind == RD_BUCKET && copy_sent[rd_ctx] && !bucket_read_sent[rd_ctx] |-> rd_fresh)
  else $error("first bucket read of context %0d after its copy is not fresh", rd_ctx);

  a_cache_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_cache_verdict && s2_verdict.verdict == VD_HIT && !s2_gen_moved |-> s2_update.cache_hit &&
          s2_update.resp_valid && s2_update.resp.status == ST_OK &&
          s2_update.resp.version == s2_verdict.version &&
          s2_update.resp.value_len == s2_verdict.value_len && !s2_update.resp.fill.valid)
  else $error("cached hit of context %0d answered wrongly", s2_ctx);

  // A flush since the admission turns a cached hit stale
  a_cache_hit_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_cache_verdict && s2_verdict.verdict == VD_HIT && s2_gen_moved |-> s2_update.cache_stale &&
          !s2_update.cache_hit && !s2_update.resp_valid && s2_update.rd_valid &&
          s2_update.rd.kind == RD_BUCKET)
  else $error("cached hit of context %0d after a flush is not stale", s2_ctx);
  c_cache_hit_flushed :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_cache_verdict && s2_verdict.verdict == VD_HIT && s2_gen_moved);

  // A fill goes only with the OK answer of a clean, uncached GET within the cache's sizes
  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.resp_valid |-> s2_update.resp.fill.valid == s2_fill_due)
  else $error("context %0d answers with fill %0d", s2_ctx, s2_update.resp.fill.valid);

  a_fill_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.resp_valid && s2_update.resp.fill.valid |->
          s2_update.resp.status == ST_OK && s2_update.resp.fill.table_id == ctx_table[s2_ctx] &&
          s2_update.resp.fill.hash == ctx_hash[s2_ctx] &&
          s2_update.resp.fill.line_addr == s2_verdict.line_addr &&
          s2_update.resp.fill.slot_lines == s2_verdict.lines &&
          s2_update.resp.fill.stamp == ctx_stamp[s2_ctx] &&
          s2_update.resp.fill.flush_gen == ctx_flush_gen[s2_ctx])
  else $error("fill request of context %0d with wrong fields", s2_ctx);

  a_fill_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && !resp_fill.valid |-> resp_fill == '0)
  else $error("answer of context %0d carries fill fields without a fill", resp_ctx);

  c_cache_copy :
  cover property (@(posedge clk) disable iff (!rst_n) copy_valid);
  c_cache_hit :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_update.cache_hit);
  c_cache_stale :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_cache_verdict && s2_verdict.verdict == VD_STALE);
  c_cache_stale_err :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_cache_verdict && s2_verdict.verdict == VD_STALE_ERR);
  c_hint_in_chain :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_source == SRC_ADMIT && hint_seen[s2_ctx] && s2_update.append);
  c_hint_batch :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_source == SRC_ADMIT && s2_batch.multi && s2_update.copy_valid);
  c_cache_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_cached_phase && s2_update.lifetime);
  c_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.resp_valid && s2_update.resp.fill.valid);

endmodule

bind ukv_ctx ukv_ctx_chk #(
    .PUT_EN(PUT_EN)
) u_ctx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .unit_rst_n(unit_rst_n),
    .free_valid(admit.free_valid),
    .free_ctx(admit.free_ctx),
    .claim(admit.claim),
    .admit_valid(admit.admit_valid),
    .admit_drop(admit.admit.drop),
    .admit_ctx(admit.admit.ctx),
    .admit_table(admit.admit.table_id),
    .admit_is_put(admit.admit.is_put),
    .admit_is_delete(admit.cond.is_delete),
    .admit_conditional(admit.cond.conditional),
    .admit_new_lines(admit.admit.new_lines),
    .admit_request(admit.reply.request_id),
    .admit_batch(admit.admit.batch),
    .admit_sig(admit.admit.hash[HASH_W-1-:SIG_W]),
    .admit_hash(admit.admit.hash),
    .free_map(free_map),
    .inflight_inc(evt.inflight_inc),
    .inflight_inc_table(evt.inflight_inc_table),
    .inflight_dec(evt.inflight_dec),
    .inflight_dec_table(evt.inflight_dec_table),
    .rd_valid(rdcmd.valid),
    .rd_ctx(rdcmd.cmd.ctx),
    .rd_kind(rdcmd.cmd.kind),
    .rd_charge(rdcmd.cmd.meta.charge),
    .rd_fresh(rdcmd.cmd.meta.fresh),
    .rd_cached(rdcmd.cmd.meta.cached),
    .verdict_valid(verdict.valid),
    .verdict_ctx(verdict.verdict.ctx),
    .lock_cmd_valid(lock.cmd_valid),
    .lock_cmd_ctx(lock.cmd.ctx),
    .lock_cmd_op(lock.cmd.op),
    .lock_cmd_deadline(lock.cmd.deadline),
    .lock_evt_valid(lock.evt_valid),
    .lock_evt_ctx(lock.evt.ctx),
    .resp_valid(resp.valid),
    .resp_ctx(resp.resp.ctx),
    .resp_fill(resp.resp.fill),
    .done_valid(resp.done_valid),
    .done_ctx(resp.done_ctx),
    .hint_valid(hint.valid),
    .hint_ctx(hint.hint_ctx),
    .copy_valid(copy.valid),
    .copy_cmd(copy.cmd),
    .tables(cfg.cfg.tables),
    .key_rsp_valid(key_rd.rsp_valid),
    .reply_rsp_valid(reply_rd.rsp_valid),
    .pend_admit(pend_admit),
    .pend_verdict(pend_verdict),
    .pend_lock(pend_lock),
    .pend_done(pend_done),
    .pend_expire(pend_expire),
    .pend_wake(pend_wake),
    .pend_share(pend_share),
    .pick_take(pick_take),
    .pick_ctx(pick_ctx),
    .pick_source(pick_source),
    .order_valid(u_events.order_valid),
    .order_ctx(u_events.order_ctx),
    .order_count(u_events.u_order.count),
    .order_fallback(u_events.pend_fallback),
    .order_succ(u_events.u_order.succ_q),
    .order_next(u_events.u_order.next_q),
    .s0_go(s0_go),
    .s0_entry(s0_entry),
    .s1_valid(s1_valid),
    .s1_entry(s1_entry),
    .s1_writer_fields           (s1_info.is_put || s1_info.is_delete || s1_info.conditional ||
     s1_info.new_lines != '0),
    .s2_valid(s2_valid),
    .s2_entry(s2_entry),
    .s2_ctx(s2_ctx),
    .s2_source(s2_source),
    .s2_entry_data(s2_entry_data),
    .s2_ctrl(s2_ctrl),
    .s2_verdict(s2_verdict),
    .s2_lock(s2_lock),
    .s2_update(s2_update),
    .s2_batch(s2_info.batch),
    .s2_hinted(s2_hinted),
    .s2_gen_moved(s2_gen_moved),
    .s2_cache_on(s2_cache_on),
    .s3_valid(s3_valid),
    .s3_entry(s3_entry),
    .s3_ctx(s3_ctx),
    .s3_update(s3_update),
    .ctrl(ctrl),
    .ctx_entry(ctx_entry),
    .entry_owned(entry_owned),
    .entry_handoff(entry_handoff),
    .entry_chain(entry_chain),
    .wheel_insert(s3_valid && s3_update.backoff),
    .wheel_ctx(s3_ctx),
    .expire_valid(expire_valid),
    .expire_ctx(expire_ctx),
    .retry_budget(cfg.cfg.retry_budget),
    .error_budget(error_budget_q),
    .stamp(stamp),
    .lifetime(cfg.cfg.lifetime),
    .replay_valid(replay.valid),
    .replay_ready(replay.ready),
    .replay_follower(replay.follower),
    .replay_leader(replay.leader),
    .replay_meta(replay.meta),
    .share_count(share_count),
    .share_busy(share_busy),
    .share_taken_q(u_share.taken_q),
    .share_taken_leader_q(u_share.taken_leader_q)
);
