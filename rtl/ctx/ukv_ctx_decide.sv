// Sequencer decision for one event

module ukv_ctx_decide
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
#(
    parameter bit PUT_EN = 1'b1
) (
    input source_e                      source,
    input logic      [       CTX_W-1:0] ctx,
    input ctx_info_t                    info,
    input ctx_ctrl_t                    ctrl,
    input ctx_data_t                    data,
    input logic      [       CTX_W-1:0] next,
    input entry_t                       entry,
    input verdict_t                     verdict,
    input lock_evt_t                    lock_evt,
    input logic      [      ADDR_W-1:0] bucket_addr,
    input logic      [      SPAN_W-1:0] span,
    input logic      [      SPAN_W-1:0] jitter_mask,
    input logic      [ERR_BUDGET_W-1:0] error_budget,
    input logic      [      LFSR_W-1:0] lfsr,

    // The failed attempt of an LE_CHANGED reaches RETRY_BUDGET
    input logic retry_spent,

    // Lifetime limit and the release record of a woken context, whose version
    // is newer than the candidate's on the same object
    input logic                       past_deadline,
    input logic         [STAMP_W-1:0] deadline,
    input release_rec_t               release_rec,
    input logic                       release_newer,

    // Leader already chosen for the group of an admitted batch key, and a leader whose
    // followers have not all taken its line or been released
    input logic             group_valid,
    input logic [CTX_W-1:0] group_leader,
    input logic             share_busy,

    // Cache hint of an admitted key, and the admission's stamp and flush generation for a fill
    input logic                   hinted,
    input logic [    STAMP_W-1:0] admit_stamp,
    input logic [FLUSH_GEN_W-1:0] flush_gen,
    // The table was flushed since the admission
    input logic                   gen_moved,
    // The table's cache bit, so that a table without the cache sends no fill
    input logic                   cache_on,

    output update_t update
);

  logic                   busy;
  logic                   same_key;
  logic                   is_put;
  logic                   is_delete;
  logic                   conditional;
  logic [OBJ_LINES_W-1:0] new_lines;
  logic [LINE_ADDR_W-1:0] bucket_line;
  logic [ SLOT_IDX_W-1:0] delete_slot;
  logic                   restart_left;
  logic [    DELAY_W-1:0] delay;
  logic                   lifetime_end;
  logic                   held_after;
  logic                   owned_after;
  logic                   share_release;
  logic                   share_resume;
  logic                   cached_phase;
  logic                   fill_fits;

  // The payloads carry their context again, the attempt count has scaled the
  // span in S1, and the jitter needs only the span's width
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fields = ^{verdict.ctx, verdict.attempt, lock_evt.ctx, lfsr[LFSR_W-1:SPAN_W]};

  // Add the jitter to the backoff span
  assign delay = DELAY_W'(span) + DELAY_W'(lfsr[SPAN_W-1:0] & jitter_mask);

  // A build without PUT has no PUT or DELETE request past admission, so every
  // PUT and DELETE branch below folds away
  if (PUT_EN) begin : g_put
    assign is_put      = info.is_put;
    assign is_delete   = info.is_delete;
    assign conditional = info.conditional;
    assign new_lines   = info.new_lines;
    assign bucket_line = bucket_addr[LINE_SHIFT+:LINE_ADDR_W];
    assign delete_slot = verdict.slot;
  end else begin : g_no_put
    // Admission answers a PUT or DELETE UNSUPPORTED before any of its fields is used
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_put;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_put = ^{info.is_put, info.is_delete, info.conditional, info.new_lines,
                          verdict.slot, retry_spent};
    assign is_put = 1'b0;
    assign is_delete = 1'b0;
    assign conditional = 1'b0;
    assign new_lines = '0;
    assign bucket_line = '0;
    assign delete_slot = '0;
  end

  // A failed read restarts while the request has error restarts left
  assign restart_left = ctrl.err_count < error_budget;

  // A plain GET waits only behind its own key
  assign busy = entry.flags.owned || entry.flags.handoff;
  assign same_key = busy && (entry.fields.owner_hash == info.hash);

  // A cached attempt waits for the verdict on its copy or on its version re-read
  assign cached_phase = ctrl.phase == PH_COPY || ctrl.phase == PH_CACHED;

  // Fill only a value that ends within the cached lines, from a slot the entry can hold
  assign fill_fits = (verdict.value_len != '0) &&
      (verdict.value_len <= VALUE_LEN_W'(FILL_VALUE_MAX)) && (verdict.lines != '0) &&
      (verdict.lines <= OBJ_LINES_W'(CACHE_LINES));

  // End a request past its deadline at every step after admission. LE_ERROR
  // keeps its own answer and log entry, and LE_EXPIRED is the lock's side of
  // the same limit. The end of a final release is late only when the limit
  // decided the release, because an earlier release has its writes queued
  // and answers the status it reached.
  always_comb begin
    if (source == SRC_LOCK) begin
      if (lock_evt.evt == LE_RELEASED && ctrl.phase == PH_RELEASE) begin
        lifetime_end = ctrl.expired;
      end else begin
        lifetime_end = (lock_evt.evt == LE_EXPIRED) || (past_deadline && lock_evt.evt != LE_ERROR);
      end
    end else begin
      lifetime_end = past_deadline &&
          (source == SRC_VERDICT || source == SRC_EXPIRY || source == SRC_WAKE ||
           (source == SRC_SHARE && !(ctrl.parked && ctrl.phase == PH_RESPOND)));
    end
  end

  // Tell the share events apart by the phase: a waiting follower is released and a parked
  // leader resumes, and a held leader starts otherwise
  assign share_release = source == SRC_SHARE && ctrl.phase == PH_SHARE;
  assign share_resume  = source == SRC_SHARE && ctrl.parked;

  // Find the lock state after the event. A restart release and an LE_CHANGED
  // leave the slot owned, and every other lock event frees it.
  always_comb begin
    held_after  = ctrl.held;
    owned_after = ctrl.lock_path && !ctrl.held;
    if (source == SRC_LOCK) begin
      held_after = lock_evt.evt == LE_GRANTED;
      owned_after = ((lock_evt.evt == LE_RELEASED) && (ctrl.phase == PH_RESTART)) ||
          (lock_evt.evt == LE_CHANGED);
    end
  end

  always_comb begin
    ctx_ctrl_t ctrl_next;
    ctx_data_t data_next;
    entry_t entry_next;
    logic issue_rd;
    rd_kind_e rd_kind;
    logic rd_locked;
    logic rd_fresh;
    logic rd_charge;
    logic rd_cached;
    logic delete_writes;
    logic issue_lock;
    lock_op_e lock_op;
    logic [OBJ_LINES_W-1:0] lock_lines;
    logic respond;
    status_e resp_status;
    logic [VALUE_LEN_W-1:0] resp_value_len;
    logic [VERSION_W-1:0] resp_version;
    logic exit_now;
    status_e exit_status;
    logic lifetime_exit;
    logic end_owner;
    logic append;
    logic take_owner;
    logic acquire;
    logic leave_chain;
    logic pass_wake;
    logic read_failed;
    logic stale_failed;
    logic fill;

    ctrl_next = ctrl;
    data_next = data;
    entry_next = entry;
    issue_rd = 1'b0;
    rd_kind = RD_BUCKET;
    rd_locked = 1'b0;
    rd_cached = 1'b0;
    issue_lock = 1'b0;
    lock_op = LK_ACQUIRE;
    lock_lines = '0;
    delete_writes = 1'b0;
    respond = 1'b0;
    resp_status = ST_OK;
    resp_value_len = '0;
    resp_version = '0;
    exit_now = 1'b0;
    exit_status = ST_OK;
    lifetime_exit = 1'b0;
    end_owner = 1'b0;
    append = 1'b0;
    take_owner = 1'b0;
    acquire = 1'b0;
    leave_chain = 1'b0;
    pass_wake = 1'b0;
    read_failed = 1'b0;
    stale_failed = 1'b0;
    fill = 1'b0;
    update = '0;

    // Decide by source
    if (lifetime_end) begin
      // A woken context leaves the chain as a plain GET would
      lifetime_exit = 1'b1;
      leave_chain = source == SRC_WAKE;
      pass_wake = source == SRC_WAKE;
    end else begin
      case (source)
        SRC_ADMIT: begin
          ctrl_next = '{
              phase: PH_IDLE,
              writer: is_put,
              owner: 1'b0,
              lock_path: 1'b0,
              held: 1'b0,
              fresh: 1'b1,
              final_status: ST_OK,
              err_count: '0,
              err_seen: 1'b0,
              candidate: 1'b0,
              expired: 1'b0,
              charge: 1'b0,
              lead: 1'b0,
              parked: 1'b0
          };
          update.share.start = info.batch.multi && info.batch.last;
          if (info.status != ST_OK) begin
            respond = 1'b1;
            resp_status = info.status;
          end else if (is_put ? busy : same_key) begin
            append = 1'b1;
          end else if (hinted && !is_put) begin
            // Copy the cached object instead of reading the bucket. A batch key that does so
            // neither leads nor follows its group.
            ctrl_next.phase   = PH_COPY;
            update.copy_valid = 1'b1;
          end else if (info.batch.multi && group_valid) begin
            // Follow the group's leader, without a read of its own
            ctrl_next.phase = PH_SHARE;
            update.share.follow = 1'b1;
            update.share.leader = group_leader;
          end else if (info.batch.multi && !info.batch.last) begin
            // Hold the leader's read until the batch's last key has been decided
            ctrl_next.lead = 1'b1;
            ctrl_next.phase = PH_HOLD;
            update.share.lead = 1'b1;
            update.share.hold = 1'b1;
          end else begin
            ctrl_next.lead = info.batch.multi;
            update.share.lead = info.batch.multi;
            take_owner = is_put;
            issue_rd = 1'b1;
            rd_kind = RD_BUCKET;
          end
        end

        SRC_VERDICT: begin
          case (verdict.verdict)
            VD_CANDIDATE: begin
              ctrl_next.candidate = 1'b1;
              data_next.line_addr = verdict.line_addr;
              data_next.lines = verdict.lines;
              issue_rd = 1'b1;
              rd_kind = ctrl.writer ? RD_LINE0 : RD_OBJECT;
            end
            VD_NOT_FOUND: begin
              exit_now = 1'b1;
              exit_status = ST_NOT_FOUND;
            end
            VD_OBJECT_OK: begin
              data_next.version   = verdict.version;
              data_next.value_len = verdict.value_len;
              if (ctrl.phase == PH_LINE0) begin
                acquire = 1'b1;
              end else if (ctrl.phase == PH_COPY) begin
                // Re-read the version of the copied object, which has no candidate of its own
                data_next.line_addr = verdict.line_addr;
                data_next.lines = verdict.lines;
                issue_rd = 1'b1;
                rd_kind = RD_VERSION;
                rd_cached = 1'b1;
              end else begin
                issue_rd = 1'b1;
                rd_kind  = RD_VERSION;
              end
            end
            VD_MISMATCH: begin
              exit_now = 1'b1;
              exit_status = ST_MISMATCH;
              resp_version = verdict.version;
            end
            VD_HIT: begin
              // A hit whose table was flushed since the admission is stale, because a LIFETIME
              // write may have let host software reuse the object's memory under its copy
              if (ctrl.phase == PH_CACHED && gen_moved) begin
                update.cache_stale = 1'b1;
                issue_rd = 1'b1;
                rd_kind = RD_BUCKET;
              end else begin
                respond = 1'b1;
                resp_status = ST_OK;
                resp_value_len = verdict.value_len;
                resp_version = verdict.version;
                update.cache_hit = ctrl.phase == PH_CACHED;

                // Fill from a clean answer of an uncached GET
                fill = verdict.clean && ctrl.phase == PH_VERSION && !ctrl.writer && !is_put && fill_fits &&
                    cache_on;
              end
            end
            VD_STALE, VD_STALE_ERR: begin
              // Go on to the bucket read at once, a failed re-read charged as an error restart.
              // Outside a cached attempt the code is undefined and ends the request.
              if (cached_phase) begin
                update.cache_stale = 1'b1;
                if (verdict.verdict == VD_STALE_ERR) begin
                  stale_failed = 1'b1;
                end else begin
                  issue_rd = 1'b1;
                  rd_kind  = RD_BUCKET;
                end
              end else begin
                exit_now = 1'b1;
                exit_status = ST_ERROR;
              end
            end
            VD_RETRY: begin
              // A PUT keeps its entry through the backoff and reads the
              // bucket again, because its key may have moved
              update.backoff  = 1'b1;
              ctrl_next.phase = PH_BACKOFF;
            end
            VD_FALLBACK: begin
              update.locked_path = 1'b1;
              ctrl_next.candidate = 1'b1;
              data_next.line_addr = verdict.line_addr;
              data_next.lines = verdict.lines;
              data_next.version = verdict.version;
              ctrl_next.writer = 1'b1;
              if (busy) begin
                append = 1'b1;
              end else begin
                take_owner = 1'b1;
                acquire = 1'b1;
              end
            end
            VD_CHECK_OK: begin
              data_next.value_len = verdict.value_len;
              issue_lock = 1'b1;
              lock_op = LK_RELEASE;
              lock_lines = is_put ? new_lines : '0;
              delete_writes = is_delete;
              ctrl_next.final_status = ST_OK;
              ctrl_next.phase = PH_RELEASE;
            end
            VD_CHECK_FAIL: begin
              // Restart at the bucket read. A locked GET whose first line finds its object not
              // live fails here before the lock, so its owned slot answers LK_RESTART without a
              // write, and a context woken without a slot reads the bucket at once.
              if (ctrl.lock_path) begin
                issue_lock = 1'b1;
                lock_op = LK_RESTART;
                ctrl_next.phase = PH_RESTART;
              end else begin
                issue_rd = 1'b1;
                rd_kind  = RD_BUCKET;
              end
            end
            VD_TOO_LARGE: begin
              exit_now = 1'b1;
              exit_status = ST_TOO_LARGE;
            end
            VD_BUSY: begin
              exit_now = 1'b1;
              exit_status = ST_BUSY;
            end
            VD_ERROR: begin
              read_failed = 1'b1;
            end
            default: begin
              exit_now = 1'b1;
              exit_status = ST_ERROR;
            end
          endcase
        end

        SRC_LOCK: begin
          if (lock_evt.evt == LE_GRANTED) begin
            ctrl_next.held = 1'b1;
            ctrl_next.err_seen = 1'b0;
            data_next.version = lock_evt.version;
            issue_rd = 1'b1;
            rd_locked = 1'b1;
            if (is_delete) begin
              rd_kind = RD_BUCKET;
            end else begin
              rd_kind = is_put ? RD_LINE0 : RD_OBJECT;
            end
          end else begin
            ctrl_next.held = 1'b0;
            if (lock_evt.evt == LE_RELEASED && ctrl.phase == PH_RESTART) begin
              issue_rd = 1'b1;
              rd_kind  = RD_BUCKET;
            end else if (lock_evt.evt == LE_CHANGED) begin
              // A failed attempt that keeps the slot: BUSY at the budget,
              // otherwise back off and read the bucket again
              if (retry_spent) begin
                exit_now = 1'b1;
                exit_status = ST_BUSY;
              end else begin
                update.backoff   = 1'b1;
                ctrl_next.charge = 1'b1;
                ctrl_next.phase  = PH_BACKOFF;
              end
            end else begin
              // Answer the final release with its status, BUSY or ERROR
              respond = 1'b1;
              case (lock_evt.evt)
                LE_RELEASED: begin
                  resp_status = ctrl.final_status;
                  if (ctrl.final_status == ST_OK) begin
                    resp_value_len = is_put ? '0 : data.value_len;
                    resp_version   = lock_evt.version;
                  end
                end
                LE_BUSY: resp_status = ST_BUSY;
                default: resp_status = ST_ERROR;
              endcase
              end_owner = ctrl.owner;
            end
          end
        end

        SRC_DONE: begin
          update.free = 1'b1;
          ctrl_next   = CTRL_IDLE;
        end

        SRC_SHARE: begin
          if (share_release) begin
            // A released follower is charged as if its own bucket read had failed
            read_failed = 1'b1;
          end else if (share_resume && ctrl.phase == PH_RESPOND) begin
            update.free = 1'b1;
            ctrl_next   = CTRL_IDLE;
          end else begin
            ctrl_next.parked = 1'b0;
            issue_rd = 1'b1;
            rd_kind = RD_BUCKET;
          end
        end

        SRC_EXPIRY: begin
          // An error restart reads the same candidate again, the others start
          // at the bucket
          issue_rd = 1'b1;
          if (ctrl.phase == PH_ERR_WAIT) begin
            rd_kind = ctrl.writer ? RD_LINE0 : RD_OBJECT;
          end else begin
            rd_kind = RD_BUCKET;
          end
        end

        default: begin
          // Wake the head of the chain
          leave_chain = 1'b1;
          if (ctrl.writer) begin
            entry_next.flags.handoff = 1'b0;
            take_owner = 1'b1;
            if (is_put || release_rec.deleted) begin
              // A locked GET behind a DELETE finds its object again, because
              // the candidate it recorded may be the deleted one
              issue_rd = 1'b1;
              rd_kind  = RD_BUCKET;
            end else begin
              // Take the version of the owner's final release on the same
              // object, which the object holds unless a host writer took it
              if (release_newer) begin
                data_next.version = release_rec.version;
              end
              acquire = 1'b1;
            end
          end else begin
            issue_rd  = 1'b1;
            rd_kind   = RD_BUCKET;
            pass_wake = 1'b1;
          end
        end
      endcase
    end

    // Restart a failed read: read again under the held lock, or back off and
    // restart the attempt at its bucket or object read
    if (read_failed) begin
      if (restart_left) begin
        ctrl_next.err_count = ctrl.err_count + 1'b1;
        if (ctrl.held) begin
          ctrl_next.err_seen = 1'b1;
          issue_lock = 1'b1;
          lock_op = LK_RETRY;
          ctrl_next.final_status = ST_ERROR;
          ctrl_next.phase = PH_RETRY;
        end else begin
          // A PUT goes back to the bucket, because its object may have
          // moved during the backoff
          update.backoff = 1'b1;
          ctrl_next.phase = (ctrl.phase == PH_BUCKET || ctrl.phase == PH_SHARE || cached_phase ||
                             is_put) ? PH_BACKOFF : PH_ERR_WAIT;
        end
      end else begin
        ctrl_next.err_seen = 1'b1;
        exit_now = 1'b1;
        exit_status = ST_ERROR;
      end
    end

    // Charge a failed re-read of a cached attempt and read the bucket at once, without backoff
    if (stale_failed) begin
      if (restart_left) begin
        ctrl_next.err_count = ctrl.err_count + 1'b1;
        issue_rd = 1'b1;
        rd_kind = RD_BUCKET;
      end else begin
        ctrl_next.err_seen = 1'b1;
        exit_now = 1'b1;
        exit_status = ST_ERROR;
      end
    end

    // Answer without a lock held, or release first when it is held
    if (exit_now) begin
      if (ctrl.held) begin
        issue_lock = 1'b1;
        lock_op = LK_RELEASE;
        lock_lines = '0;
        ctrl_next.final_status = exit_status;
        ctrl_next.phase = PH_RELEASE;
      end else begin
        if (ctrl.lock_path) begin
          issue_lock = 1'b1;
          lock_op = LK_FINISH;
        end
        respond = 1'b1;
        resp_status = exit_status;
        end_owner = ctrl.owner;
      end
    end

    // Answer ERROR at the lifetime limit, after releasing a held lock
    if (lifetime_exit) begin
      update.lifetime = 1'b1;
      ctrl_next.held  = held_after;
      if (held_after) begin
        issue_lock = 1'b1;
        lock_op = LK_RELEASE;
        lock_lines = '0;
        ctrl_next.final_status = ST_ERROR;
        ctrl_next.expired = 1'b1;
        ctrl_next.phase = PH_RELEASE;
      end else begin
        if (owned_after) begin
          issue_lock = 1'b1;
          lock_op = LK_FINISH;
        end
        respond = 1'b1;
        resp_status = ST_ERROR;
        end_owner = ctrl.owner;
      end
    end

    // Take the lock on the recorded candidate
    if (acquire) begin
      issue_lock = 1'b1;
      lock_op = LK_ACQUIRE;
      lock_lines = data_next.lines;
      ctrl_next.lock_path = 1'b1;
      ctrl_next.phase = PH_ACQUIRE;
    end

    // Join the chain of the entry
    if (append) begin
      ctrl_next.phase = PH_WAIT;
      entry_next.flags.chain = 1'b1;
      entry_next.fields.tail = ctx;
      if (entry.flags.chain) begin
        update.link_we   = 1'b1;
        update.link_ctx  = entry.fields.tail;
        update.link_next = ctx;
      end else begin
        entry_next.fields.head = ctx;
      end
      update.entry_we = 1'b1;
      update.append   = 1'b1;
    end

    // Leave the chain at its head
    if (leave_chain) begin
      if (entry.fields.tail == ctx) begin
        entry_next.flags.chain = 1'b0;
      end else begin
        entry_next.fields.head = next;
      end
      update.entry_we = 1'b1;
    end

    // Wake the next waiter with the release record, or end the hand-off
    if (pass_wake) begin
      if (entry.fields.tail == ctx) begin
        entry_next.flags.handoff = 1'b0;
      end else begin
        update.wake = 1'b1;
        update.wake_ctx = next;
        update.release_rec = release_rec;
      end
    end

    if (take_owner) begin
      ctrl_next.owner = 1'b1;
      entry_next.flags.owned = 1'b1;
      entry_next.fields.owner = ctx;
      entry_next.fields.owner_hash = info.hash;
      update.entry_we = 1'b1;
    end

    // Hand the entry on when the owner leaves for good. Only a release has
    // written a version the next locked GET can use.
    if (end_owner) begin
      ctrl_next.owner = 1'b0;
      entry_next.flags.owned = 1'b0;
      entry_next.flags.handoff = entry.flags.chain;
      if (entry.flags.chain) begin
        update.wake = 1'b1;
        update.wake_ctx = entry.fields.head;
        update.release_rec = '{
            valid: source == SRC_LOCK && lock_evt.evt == LE_RELEASED,
            deleted: is_delete && source == SRC_LOCK && lock_evt.evt == LE_RELEASED,
            line_addr: data.line_addr,
            version: lock_evt.version
        };
      end
      update.entry_we = 1'b1;
    end

    // A share event ends the park in every case
    if (source == SRC_SHARE) begin
      ctrl_next.parked = 1'b0;
    end

    // Share the leader's first line when its verdict names a candidate or no key, and release
    // the followers on any other end of that read
    if (ctrl.lead && (source == SRC_VERDICT || lifetime_exit)) begin
      ctrl_next.lead = 1'b0;
      update.share.first = 1'b1;
      update.share.good = source == SRC_VERDICT && !lifetime_exit &&
          (verdict.verdict == VD_CANDIDATE || verdict.verdict == VD_NOT_FOUND);
    end

    // A follower's first decision after its admission takes the replayed line, which stands
    // for its first bucket read
    if (source == SRC_VERDICT && ctrl.phase == PH_SHARE) begin
      update.share.taken = 1'b1;
      ctrl_next.fresh = 1'b0;
    end

    // Park a leader's further bucket read or its free while a follower still needs the line
    // kept in the validator
    if (share_busy && !ctrl.lead && ((issue_rd && rd_kind == RD_BUCKET) || update.free)) begin
      update.share.park = 1'b1;
      if (update.free) begin
        update.free = 1'b0;
        ctrl_next   = ctrl;
      end else begin
        issue_rd = 1'b0;
        ctrl_next.phase = PH_BUCKET;
      end
      ctrl_next.parked = 1'b1;
    end

    // Build the read command
    if (issue_rd) begin
      case (rd_kind)
        RD_BUCKET: ctrl_next.phase = rd_locked ? PH_CHECK : PH_BUCKET;
        RD_OBJECT: ctrl_next.phase = rd_locked ? PH_CHECK : PH_OBJECT;
        RD_VERSION: ctrl_next.phase = rd_cached ? PH_CACHED : PH_VERSION;
        default: ctrl_next.phase = rd_locked ? PH_CHECK : PH_LINE0;
      endcase
    end
    rd_fresh  = (rd_kind == RD_BUCKET) && ctrl_next.fresh;
    rd_charge = (rd_kind == RD_BUCKET) && ctrl_next.charge;
    if (issue_rd && rd_kind == RD_BUCKET) begin
      ctrl_next.fresh  = 1'b0;
      ctrl_next.charge = 1'b0;
    end
    update.rd_valid = issue_rd;
    update.rd = '{
        ctx: ctx,
        kind: rd_kind,
        table_id: info.table_id,
        addr:
        (
        rd_kind == RD_BUCKET
        ) ?
        bucket_addr
        :
        ADDR_W
        '(
        {data_next.line_addr, LINE_SHIFT'(0)}
        ),
        lines: (rd_kind == RD_OBJECT) ? data_next.lines : OBJ_LINES_W'(1),
        meta: '{
            fresh: rd_fresh,
            locked: rd_locked,
            is_put: is_put,
            charge: rd_charge,
            cached: rd_cached,
            new_lines: new_lines,
            sig: info.hash[HASH_W-1-:SIG_W]
        }
    };

    // Build the lock command
    update.lock_valid = issue_lock;
    update.lock = '{
        ctx: ctx,
        op: lock_op,
        is_put: is_put,
        conditional: conditional,
        delete_writes: delete_writes,
        table_id: info.table_id,
        line_addr: data_next.line_addr,
        lines: lock_lines,
        version: data_next.version,
        deadline: deadline,
        bucket_line: bucket_line,
        slot: delete_slot
    };

    // Build the response
    if (respond) begin
      ctrl_next.phase = PH_RESPOND;
    end
    update.resp_valid = respond;
    update.resp = '{
        ctx: ctx,
        status: resp_status,
        value_len: resp_value_len,
        version: resp_version,
        fill: '0
    };
    if (fill) begin
      update.resp.fill = '{
          valid: 1'b1,
          table_id: info.table_id,
          hash: info.hash,
          line_addr: verdict.line_addr,
          slot_lines: verdict.lines,
          stamp: admit_stamp,
          flush_gen: flush_gen
      };
    end

    // Ask the cache for a copy of the hinted object
    update.copy  = '{ctx: ctx, table_id: info.table_id, hash: info.hash};

    update.ctrl  = ctrl_next;
    update.data  = data_next;
    update.entry = entry_next;
    update.delay = delay;
  end

endmodule
