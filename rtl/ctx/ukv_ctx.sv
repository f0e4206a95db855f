// Context table and lifecycle sequencer

module ukv_ctx
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
#(
    parameter bit PUT_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic clk,
    input logic rst_n,

    // Free-running cycle count of the lock slots, the timebase of deadlines
    input logic [STAMP_W-1:0] stamp,

    ukv_cfg_if.unit    cfg,
    ukv_admit_if.ctx   admit,
    ukv_hint_if.ctx    hint,
    ukv_copy_if.ctx    copy,
    ukv_ctxrd_if.dst   key_rd,
    ukv_ctxrd_if.dst   reply_rd,
    ukv_rdcmd_if.src   rdcmd,
    ukv_verdict_if.dst verdict,
    ukv_replay_if.ctx  replay,
    ukv_lock_if.ctx    lock,
    ukv_resp_if.ctx    resp,
    ukv_event_if.src   evt
);

  // Reset the unit from a registered copy of rst_n, which keeps the reset port off the unit's
  // reset tree
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  if (TABLES != 1 && TABLES != NUM_TABLES) begin : g_bad_tables
    $error("ukv_ctx: TABLES must be 1 or %0d", NUM_TABLES);
  end

  localparam int unsigned BASE_HIGH_W = ADDR_W - LINE_SHIFT - GEOM_MAX;

  // Per-context storage. The admission fields with the deadline, the candidate
  // and the release record are in RAMs read in S0. The control state, which
  // reset clears, the chain links and the conflict index of each context,
  // which the event pick needs every cycle, are flops.
  ctx_ctrl_t                            ctrl              [  NUM_CTX];
  logic         [            CTX_W-1:0] next_ctx          [  NUM_CTX];
  logic         [       CONFLICT_W-1:0] ctx_entry         [  NUM_CTX];
  logic         [          NUM_CTX-1:0] hint_q;

  // Admission
  logic                                 admit_take;
  logic                                 admit_drop;
  logic         [          NUM_CTX-1:0] free_map;

  // Event sources
  logic                                 pick_valid;
  logic         [            CTX_W-1:0] pick_ctx;
  source_e                              pick_source;
  logic         [       CONFLICT_W-1:0] pick_entry;
  logic                                 pick_ready;
  logic                                 pick_take;
  verdict_t                             verdict_data;
  lock_evt_t                            lock_data;
  logic         [          NUM_CTX-1:0] pend_admit;
  logic         [          NUM_CTX-1:0] pend_verdict;
  logic         [          NUM_CTX-1:0] pend_lock;
  logic         [          NUM_CTX-1:0] pend_done;
  logic         [          NUM_CTX-1:0] pend_expire;
  logic         [          NUM_CTX-1:0] pend_wake;
  logic                                 expire_valid;
  logic         [            CTX_W-1:0] expire_ctx;

  // Pipeline stages
  logic                                 s0_valid;
  logic         [            CTX_W-1:0] s0_ctx;
  source_e                              s0_source;
  logic         [       CONFLICT_W-1:0] s0_entry;
  logic                                 s0_hold;
  logic                                 s0_go;

  logic                                 s1_valid;
  logic         [            CTX_W-1:0] s1_ctx;
  source_e                              s1_source;
  logic         [       CONFLICT_W-1:0] s1_entry;
  ctx_info_t                            s1_info;
  logic         [          STAMP_W-1:0] s1_deadline;
  logic                                 s1_past_deadline;
  ctx_data_t                            s1_data;
  entry_t                               s1_entry_data;
  logic                                 s1_release_newer;
  logic                                 s1_from_lock;
  logic                                 s1_from_share;
  logic                                 s1_retry_spent;
  logic                                 s1_share_busy;
  logic         [          STAMP_W-1:0] s1_admit_stamp;
  logic         [      FLUSH_GEN_W-1:0] s1_flush_gen;
  logic         [         GEOM_MAX-1:0] s1_bucket_index;

  logic                                 s2_valid;
  logic         [            CTX_W-1:0] s2_ctx;
  source_e                              s2_source;
  logic         [       CONFLICT_W-1:0] s2_entry;
  ctx_info_t                            s2_info;
  ctx_info_t                            s2_info_cmd;
  ctx_ctrl_t                            s2_ctrl;
  ctx_data_t                            s2_data;
  logic         [          STAMP_W-1:0] s2_deadline;
  logic                                 s2_past_deadline;
  logic                                 s2_release_newer;
  logic                                 s2_retry_spent;
  logic         [            CTX_W-1:0] s2_next;
  entry_t                               s2_entry_data;
  verdict_t                             s2_verdict;
  lock_evt_t                            s2_lock;
  logic         [           ADDR_W-1:0] s2_bucket_addr;
  logic         [           GEOM_MAX:0] s2_index_sum;
  logic         [      BASE_HIGH_W-1:0] s2_base_high;
  logic         [      BASE_HIGH_W-1:0] s2_base_high_inc;
  logic         [           SPAN_W-1:0] s2_span;
  logic         [           SPAN_W-1:0] s2_jitter_mask;
  logic                                 s2_share_busy;
  logic                                 s2_group_valid;
  logic         [            CTX_W-1:0] s2_group_leader;
  logic                                 s2_hinted;
  logic         [          STAMP_W-1:0] s2_admit_stamp;
  logic         [      FLUSH_GEN_W-1:0] s2_flush_gen;
  logic                                 s1_gen_moved;
  logic                                 s2_gen_moved;
  logic         [           TABLES-1:0] cache_on_q;
  logic                                 s1_cache_on;
  logic                                 s2_cache_on;
  update_t                              s2_update;

  logic                                 s3_valid;
  logic         [            CTX_W-1:0] s3_ctx;
  logic         [       CONFLICT_W-1:0] s3_entry;
  logic         [          TABLE_W-1:0] s3_table;
  update_t                              s3_update;
  logic         [     WHEEL_SLOT_W-1:0] s3_insert_slot;

  logic         [     WHEEL_SLOT_W-1:0] wheel_now;
  logic                                 free_offer;
  logic         [           LFSR_W-1:0] lfsr;
  logic         [     NUM_CONFLICT-1:0] entry_owned;
  logic         [     NUM_CONFLICT-1:0] entry_handoff;
  logic         [     NUM_CONFLICT-1:0] entry_chain;

  // Configuration, registered at the unit's edge
  logic         [ADDR_W-LINE_SHIFT-1:0] tbl_base_q        [   TABLES];
  logic         [         GEOM_MAX-1:0] tbl_mask_q        [   TABLES];
  logic         [                 15:0] backoff_base_q;
  logic         [                  3:0] backoff_max_q;
  logic         [     ERR_BUDGET_W-1:0] error_budget_q;
  logic         [        ATTEMPT_W-1:0] retry_last_q;
  logic         [          STAMP_W-1:0] stamp_q;
  logic         [          STAMP_W-1:0] lifetime_ahead_q;
  logic         [          STAMP_W-1:0] admit_deadline_q;
  logic         [      FLUSH_GEN_W-1:0] flush_gen_q       [   TABLES];
  logic         [      FLUSH_GEN_W-1:0] admit_flush_gen;

  // Release records of woken contexts
  release_rec_t                         s1_release_rec;
  release_rec_t                         s2_release_rec;

  // Batch groups and followers
  logic         [        BATCH_MAX-1:0] group_valid_q;
  logic         [            CTX_W-1:0] group_leader_q    [BATCH_MAX];
  logic         [          NUM_CTX-1:0] share_set;
  logic                                 replay_load;
  logic         [            CTX_W-1:0] replay_load_ctx;
  logic         [            SIG_W-1:0] replay_sig;
  logic                                 replay_valid;
  logic         [            CTX_W-1:0] replay_follower;
  logic         [            CTX_W-1:0] replay_leader;

  // Follower state, read by the checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [          NUM_CTX-1:0] share_busy;
  logic         [          NUM_CTX-1:0] pend_share;
  logic         [          NUM_CTX-1:0] share_held;
  logic         [          NUM_CTX-1:0] share_waiting;
  logic         [          NUM_CTX-1:0] share_replay_pend;
  logic         [          NUM_CTX-1:0] share_parked;
  logic         [                  2:0] share_count       [  NUM_CTX];
  logic         [            CTX_W-1:0] share_leader_of   [  NUM_CTX];
  /* verilator lint_on UNUSEDSIGNAL */

  // Take admitted requests
  assign admit_take = admit.admit_valid && !admit.admit.drop;
  assign admit_drop = admit.admit_valid && admit.admit.drop;

  // Register the settings that the pipeline uses. A change reaches requests
  // in flight one cycle later, which the register contract allows. The index
  // masks are used at admission alone.
  always_ff @(posedge clk) begin
    for (int t = 0; t < TABLES; t++) begin
      tbl_base_q[t]  <= cfg.cfg.tables[t].base[ADDR_W-1:LINE_SHIFT];
      tbl_mask_q[t]  <= ~({GEOM_MAX{1'b1}} << cfg.cfg.tables[t].geom);
      flush_gen_q[t] <= cfg.cfg.tables[t].flush_gen;
      cache_on_q[t]  <= cfg.cfg.tables[t].cache_enable;
    end
    backoff_base_q <= cfg.cfg.backoff_base;
    backoff_max_q  <= cfg.cfg.backoff_max;
    error_budget_q <= cfg.cfg.error_budget;
  end

  // Keep the last attempt below RETRY_BUDGET, taking a budget of zero as one as
  // the validator does
  always_ff @(posedge clk) begin
    retry_last_q <= (cfg.cfg.retry_budget == '0) ? '0 : cfg.cfg.retry_budget - 1'b1;
  end

  // Form the deadline of an admission in this cycle, stamp + LIFETIME, from
  // registers alone. The setting is taken two ahead because the stamp it is
  // added to is two cycles old.
  always_ff @(posedge clk) begin
    stamp_q          <= stamp;
    lifetime_ahead_q <= cfg.cfg.lifetime + STAMP_W'(2);
    admit_deadline_q <= stamp_q + lifetime_ahead_q;
  end

  // Keep the admission fields, without the PUT and DELETE fields in a build
  // without PUT
  localparam int unsigned STATUS_W = $bits(status_e);
  localparam int unsigned BATCH_W = $bits(batch_t);
  localparam int unsigned INFO_FULL_W = $bits(ctx_info_t);
  localparam int unsigned INFO_W = PUT_EN ? INFO_FULL_W : TABLE_W + HASH_W + STATUS_W + BATCH_W;

  logic [INFO_W-1:0] info_wdata;
  logic [INFO_W-1:0] info_rdata;

  if (PUT_EN) begin : g_info_put
    ctx_info_t admit_info;
    assign admit_info = '{
            is_put: admit.admit.is_put || admit.cond.is_delete,
            is_delete: admit.cond.is_delete,
            conditional: admit.cond.conditional,
            table_id: admit.admit.table_id,
            hash: admit.admit.hash,
            new_lines: admit.admit.new_lines,
            status: admit.admit.status,
            batch: admit.admit.batch
        };
    assign info_wdata = admit_info;
    assign s1_info = ctx_info_t'(info_rdata);
  end else begin : g_info_get
    // A PUT or DELETE is answered at admission, from its early status
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_put;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_put = ^{admit.admit.is_put, admit.admit.new_lines, admit.cond};
    assign info_wdata = {
      admit.admit.table_id, admit.admit.hash, admit.admit.status, admit.admit.batch
    };
    assign s1_info = '{
            is_put: 1'b0,
            is_delete: 1'b0,
            conditional: 1'b0,
            table_id: info_rdata[INFO_W-1-:TABLE_W],
            hash: info_rdata[HASH_W+STATUS_W+BATCH_W-1-:HASH_W],
            new_lines: '0,
            status: status_e'(info_rdata[STATUS_W+BATCH_W-1-:STATUS_W]),
            batch: batch_t'(info_rdata[BATCH_W-1:0])
        };
  end

  // Take the table's flush generation for a fill from the registered settings, so that a flush
  // in the cycle of the admission leaves the fill with the older generation, which cannot commit
  if (TABLES == 1) begin : g_one_gen
    assign admit_flush_gen = flush_gen_q[0];
  end else begin : g_gens
    assign admit_flush_gen = flush_gen_q[admit.admit.table_id];
  end

  // Fix the bucket index of every bucket read at admission. A batch key takes the geometry of
  // its batch's descriptor snapshot, which can be older than the live one when the batch waited
  // for contexts, and any other request takes its table's geometry of the admission cycle.
  logic [GEOM_MAX-1:0] admit_live_mask;
  logic [GEOM_MAX-1:0] admit_mask;
  logic [GEOM_MAX-1:0] admit_bucket_index;

  if (TABLES == 1) begin : g_one_mask
    assign admit_live_mask = tbl_mask_q[0];
  end else begin : g_masks
    assign admit_live_mask = tbl_mask_q[admit.admit.table_id];
  end

  assign admit_mask = admit.admit.batch.multi ? ~({GEOM_MAX{1'b1}} << admit.admit.geom) :
      admit_live_mask;
  assign admit_bucket_index = admit.admit.hash[GEOM_MAX-1:0] & admit_mask;

  // Keep the admission stamp and flush generation beside the deadline, for the fill request,
  // and the bucket index for the bucket address
  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(2 * STAMP_W + FLUSH_GEN_W + GEOM_MAX + INFO_W)
  ) u_info_ram (
      .clk  (clk),
      .we   (admit_take),
      .waddr(admit.admit.ctx),
      .wdata({admit_deadline_q, stamp, admit_flush_gen, admit_bucket_index, info_wdata}),
      .re   (s0_go),
      .raddr(s0_ctx),
      .rdata({s1_deadline, s1_admit_stamp, s1_flush_gen, s1_bucket_index, info_rdata})
  );

  // Record the cache hint of each admission. It comes in the cycle after the admission, and S1
  // reads it two cycles after the admission at the earliest, so the flop needs no forwarding.
  // Every decision of the context clears it, and the first one after an admission is the
  // admission's own. The admission clears it as well, so that no hint outlives a dropped one.
  // That clear is taken from registers in the hint's own cycle, where the hint wins, to keep
  // it off the admission port's fan-out.
  logic             hint_clear_q;
  logic [CTX_W-1:0] hint_clear_ctx_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      hint_clear_q <= 1'b0;
    end else begin
      hint_clear_q <= admit.admit_valid;
    end
    hint_clear_ctx_q <= admit.admit.ctx;
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      hint_q <= '0;
    end else begin
      if (s3_valid) begin
        hint_q[s3_ctx] <= 1'b0;
      end
      if (hint_clear_q) begin
        hint_q[hint_clear_ctx_q] <= 1'b0;
      end
      if (hint.valid) begin
        hint_q[hint.hint_ctx] <= 1'b1;
      end
    end
  end

  // Keep the conflict index of each context for the event pick
  always_ff @(posedge clk) begin
    if (admit_take) begin
      ctx_entry[admit.admit.ctx] <= admit.admit.hash[CONFLICT_W-1:0];
    end
  end

  // Offer free contexts
  ukv_ctx_free u_free (
      .clk        (clk),
      .rst_n      (unit_rst_n),
      .offer_valid(free_offer),
      .offer_ctx  (admit.free_ctx),
      .claim      (admit.claim),
      .drop_valid (admit_drop),
      .drop_ctx   (admit.admit.ctx),
      .done_valid (s3_valid && s3_update.free),
      .done_ctx   (s3_ctx),
      .free_map   (free_map),
      .free_count (admit.free_count)
  );

  // Keep key and reply records
  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(key_rd.WIDTH)
  ) u_key_ram (
      .clk  (clk),
      .we   (admit_take),
      .waddr(admit.admit.ctx),
      .wdata(key_rd.WIDTH'({admit.cond, admit.key_rec})),
      .re   (key_rd.req_valid),
      .raddr(key_rd.req_ctx),
      .rdata(key_rd.rsp_data)
  );

  // Size the reply record by the port, which the top level sets to REPLY_W
  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(reply_rd.WIDTH)
  ) u_reply_ram (
      .clk  (clk),
      .we   (admit_take),
      .waddr(admit.admit.ctx),
      .wdata(reply_rd.WIDTH'(admit.reply)),
      .re   (reply_rd.req_valid),
      .raddr(reply_rd.req_ctx),
      .rdata(reply_rd.rsp_data)
  );

  // Flag the record read responses, gated with rst_n as the command valids are
  logic key_rsp_q;
  logic reply_rsp_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      key_rsp_q   <= 1'b0;
      reply_rsp_q <= 1'b0;
    end else begin
      key_rsp_q   <= key_rd.req_valid;
      reply_rsp_q <= reply_rd.req_valid;
    end
  end

  assign key_rd.rsp_valid   = rst_n && key_rsp_q;
  assign reply_rd.rsp_valid = rst_n && reply_rsp_q;

  // Buffer events and pick one per cycle
  ukv_ctx_events u_events (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .admit_valid  (admit_take),
      .admit_ctx    (admit.admit.ctx),
      .verdict_valid(verdict.valid),
      .verdict      (verdict.verdict),
      .lock_valid   (lock.evt_valid),
      .lock_evt     (lock.evt),
      .done_valid   (resp.done_valid),
      .done_ctx     (resp.done_ctx),
      .expire_valid (expire_valid),
      .expire_ctx   (expire_ctx),
      .wake_valid   (s3_valid && s3_update.wake),
      .wake_ctx     (s3_update.wake_ctx),
      .share_set    (share_set),
      .ctx_entry    (ctx_entry),
      .admit_entry  (admit.admit.hash[CONFLICT_W-1:0]),
      .pick_valid   (pick_valid),
      .pick_ctx     (pick_ctx),
      .pick_entry   (pick_entry),
      .pick_source  (pick_source),
      .ready        (pick_ready),
      .read_valid   (s0_go),
      .read_ctx     (s0_ctx),
      .verdict_data (verdict_data),
      .lock_data    (lock_data),
      .pend_admit   (pend_admit),
      .pend_verdict (pend_verdict),
      .pend_lock    (pend_lock),
      .pend_done    (pend_done),
      .pend_expire  (pend_expire),
      .pend_wake    (pend_wake),
      .pend_share   (pend_share)
  );

  // Hold S0 while an older event on the same conflict entry is in S1 to S3.
  // Events of one context share its entry, so this also covers the context.
  assign s0_hold = s0_valid && ((s1_valid && (s1_entry == s0_entry)) ||
                                (s2_valid && (s2_entry == s0_entry)) ||
                                (s3_valid && (s3_entry == s0_entry)));
  assign s0_go = s0_valid && !s0_hold;
  assign pick_ready = !s0_valid || s0_go;
  assign pick_take = pick_valid && pick_ready;

  // Stage S0, arbitration
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      s0_valid <= 1'b0;
    end else if (!s0_valid || s0_go) begin
      s0_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!s0_valid || s0_go) begin
      s0_ctx    <= pick_ctx;
      s0_source <= pick_source;
      s0_entry  <= pick_entry;
    end
  end

  // Read the conflict entry as the event leaves S0
  ukv_ctx_conflict u_conflict (
      .clk        (clk),
      .rst_n      (unit_rst_n),
      .read_valid (s0_go),
      .read_index (s0_entry),
      .read_entry (s1_entry_data),
      .write_valid(s3_valid && s3_update.entry_we),
      .write_index(s3_entry),
      .write_entry(s3_update.entry),
      .owned      (entry_owned),
      .handoff    (entry_handoff),
      .chain      (entry_chain)
  );

  // Read the candidate as the event leaves S0. The interlock has let every
  // older event of the context write it in S3 by then.
  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH($bits(ctx_data_t))
  ) u_data_ram (
      .clk  (clk),
      .we   (s3_valid),
      .waddr(s3_ctx),
      .wdata(s3_update.data),
      .re   (s0_go),
      .raddr(s0_ctx),
      .rdata(s1_data)
  );

  // Keep the release record that a wake-up hands to its context
  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH($bits(release_rec_t))
  ) u_release_ram (
      .clk  (clk),
      .we   (s3_valid && s3_update.wake),
      .waddr(s3_update.wake_ctx),
      .wdata(s3_update.release_rec),
      .re   (s0_go),
      .raddr(s0_ctx),
      .rdata(s1_release_rec)
  );

  // Stage S1, admission fields and candidate from the RAMs
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_go;
    end
  end

  always_ff @(posedge clk) begin
    s1_ctx        <= s0_ctx;
    s1_source     <= s0_source;
    s1_entry      <= s0_entry;
    s1_from_lock  <= s0_source == SRC_LOCK;
    s1_from_share <= s0_source == SRC_SHARE;
  end

  // Select the table descriptor. The base is the live one, and the bucket index
  // is the one kept at admission.
  logic [ADDR_W-LINE_SHIFT-1:0] s1_table_base;

  if (TABLES == 1) begin : g_one_table
    assign s1_table_base = tbl_base_q[0];
    assign s1_gen_moved  = s1_flush_gen != flush_gen_q[0];
    assign s1_cache_on   = cache_on_q[0];
  end else begin : g_tables
    assign s1_table_base = tbl_base_q[s1_info.table_id];
    assign s1_gen_moved  = s1_flush_gen != flush_gen_q[s1_info.table_id];
    assign s1_cache_on   = cache_on_q[s1_info.table_id];
  end

  // Add the bucket index to the low base bits and increment the high base
  // bits in S1. S2 only selects the high bits by the carry, so no carry
  // chain lies in front of the decision.
  logic [     GEOM_MAX:0] s1_index_sum;
  logic [BASE_HIGH_W-1:0] s1_base_high;
  logic [BASE_HIGH_W-1:0] s1_base_high_inc;

  assign s1_index_sum = {1'b0, s1_table_base[GEOM_MAX-1:0]} + {1'b0, s1_bucket_index};
  assign s1_base_high = s1_table_base[ADDR_W-LINE_SHIFT-1:GEOM_MAX];
  assign s1_base_high_inc = s1_base_high + 1'b1;

  // Scale the backoff span by the attempt count. The span and the jitter mask
  // are registered, so S2 only adds the jitter. An LE_CHANGED fails the attempt
  // after the one counted by the verdict that led to its acquire, which is
  // still the context's payload in the verdict RAM, so its shift is that count
  // itself.
  logic [ATTEMPT_W-1:0] s1_shift;
  logic [   SPAN_W-1:0] s1_span;
  logic [   SPAN_W-1:0] s1_jitter_mask;

  always_comb begin
    s1_shift = s1_from_share ? '0 : verdict_data.attempt;
    if (!s1_from_lock && s1_shift != '0) begin
      s1_shift = s1_shift - 1'b1;
    end
    if ({1'b0, s1_shift} > backoff_max_q) begin
      s1_shift = backoff_max_q[ATTEMPT_W-1:0];
    end
    s1_span        = SPAN_W'(backoff_base_q) << s1_shift;
    s1_jitter_mask = (s1_span == '0) ? '0 : s1_span - 1'b1;
  end

  // Check whether the failed attempt of an LE_CHANGED reaches RETRY_BUDGET
  assign s1_retry_spent = verdict_data.attempt >= retry_last_q;

  // Compare the deadline with the stamp of this cycle, which is stamp_q + 1.
  // The request is late when stamp_q - deadline is not negative, and the
  // difference wraps, which allows any LIFETIME below 2^31.
  logic [STAMP_W-1:0] s1_overtime;

  assign s1_overtime      = stamp_q - s1_deadline;
  assign s1_past_deadline = !s1_overtime[STAMP_W-1];

  // Check whether the release record names the candidate with a newer version
  logic [VERSION_W-1:0] s1_version_gap;

  assign s1_version_gap = s1_data.version - s1_release_rec.version;
  assign s1_release_newer = s1_release_rec.valid &&
      (s1_release_rec.line_addr == s1_data.line_addr) && s1_version_gap[VERSION_W-1];

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_ctx           <= s1_ctx;
    s2_source        <= s1_source;
    s2_entry         <= s1_entry;
    s2_info          <= s1_info;
    s2_ctrl          <= ctrl[s1_ctx];
    s2_data          <= s1_data;
    s2_deadline      <= s1_deadline;
    s2_past_deadline <= s1_past_deadline;
    s2_release_rec   <= s1_release_rec;
    s2_release_newer <= s1_release_newer;
    s2_retry_spent   <= s1_retry_spent;
    s2_next          <= next_ctx[s1_ctx];
    s2_entry_data    <= s1_entry_data;
    s2_verdict       <= verdict_data;
    s2_lock          <= lock_data;
    s2_index_sum     <= s1_index_sum;
    s2_base_high     <= s1_base_high;
    s2_base_high_inc <= s1_base_high_inc;
    s2_span          <= s1_span;
    s2_jitter_mask   <= s1_jitter_mask;
    s2_share_busy    <= s1_share_busy;
    s2_hinted        <= hint_q[s1_ctx];
    s2_admit_stamp   <= s1_admit_stamp;
    s2_flush_gen     <= s1_flush_gen;
    s2_gen_moved     <= s1_gen_moved;
    s2_cache_on      <= s1_cache_on;
  end

  // Find the leader of an admitted key's group among the keys of its batch decided so far. The
  // batch's first key finds none, and no key of another batch is decided in between, because
  // admissions are decided in arrival order.
  assign s2_group_valid  = group_valid_q[s2_info.batch.group] && (s2_info.batch.index != '0);
  assign s2_group_leader = group_leader_q[s2_info.batch.group];

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      group_valid_q <= '0;
    end else if (s2_valid && s2_source == SRC_ADMIT && s2_info.batch.multi) begin
      group_valid_q <= (s2_info.batch.index == '0) ? '0 : group_valid_q;
      if (s2_update.share.lead) begin
        group_valid_q[s2_info.batch.group] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && s2_update.share.lead) begin
      group_leader_q[s2_info.batch.group] <= s2_ctx;
    end
  end

  // Bucket address, table base plus (hash AND (2^geometry - 1)) lines
  assign s2_bucket_addr = {
    s2_index_sum[GEOM_MAX] ? s2_base_high_inc : s2_base_high,
    s2_index_sum[GEOM_MAX-1:0],
    LINE_SHIFT'(0)
  };

  // Commands name table 0 alone in a one-table build, where no other table
  // gets past admission
  always_comb begin
    s2_info_cmd = s2_info;
    if (TABLES == 1) begin
      s2_info_cmd.table_id = '0;
    end
  end

  // Stage S2, decide
  ukv_ctx_decide #(
      .PUT_EN(PUT_EN)
  ) u_decide (
      .source       (s2_source),
      .ctx          (s2_ctx),
      .info         (s2_info_cmd),
      .ctrl         (s2_ctrl),
      .data         (s2_data),
      .next         (s2_next),
      .entry        (s2_entry_data),
      .verdict      (s2_verdict),
      .lock_evt     (s2_lock),
      .bucket_addr  (s2_bucket_addr),
      .span         (s2_span),
      .jitter_mask  (s2_jitter_mask),
      .error_budget (error_budget_q),
      .lfsr         (lfsr),
      .retry_spent  (s2_retry_spent),
      .past_deadline(s2_past_deadline),
      .deadline     (s2_deadline),
      .release_rec  (s2_release_rec),
      .release_newer(s2_release_newer),
      .group_valid  (s2_group_valid),
      .group_leader (s2_group_leader),
      .share_busy   (s2_share_busy),
      .hinted       (s2_hinted),
      .admit_stamp  (s2_admit_stamp),
      .flush_gen    (s2_flush_gen),
      .gen_moved    (s2_gen_moved),
      .cache_on     (s2_cache_on),
      .update       (s2_update)
  );

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_ctx    <= s2_ctx;
    s3_entry  <= s2_entry;
    s3_table  <= s2_info.table_id;
    s3_update <= s2_update;

    // The wheel has moved on by one slot when the backoff reaches it
    s3_insert_slot <= wheel_now + 1'b1 + s2_update.delay[WHEEL_SLOT_W-1:0];
  end

  // Stage S3, write the context state
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      ctrl <= '{default: CTRL_IDLE};
    end else if (s3_valid) begin
      ctrl[s3_ctx] <= s3_update.ctrl;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid && s3_update.link_we) begin
      next_ctx[s3_update.link_ctx] <= s3_update.link_next;
    end
  end

  // Step the jitter source once per backoff as S2 uses it, so that back-to-back
  // backoffs draw different values
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      lfsr <= LFSR_SEED;
    end else if (s2_valid && s2_update.backoff) begin
      lfsr <= {1'b0, lfsr[LFSR_W-1:1]} ^ (lfsr[0] ? LFSR_TAPS : '0);
    end
  end

  // Wait out backoffs
  ukv_ctx_wheel u_wheel (
      .clk         (clk),
      .rst_n       (unit_rst_n),
      .insert_valid(s3_valid && s3_update.backoff),
      .insert_ctx  (s3_ctx),
      .insert_delay(s3_update.delay),
      .insert_slot (s3_insert_slot),
      .now         (wheel_now),
      .expire_valid(expire_valid),
      .expire_ctx  (expire_ctx)
  );

  // Emit commands. The valids are gated with rst_n itself, because the unit's registers are
  // reset a cycle after it falls. The free offer is gated with the copy instead, because it
  // reaches mac_rx_tready through the admission logic of ukv_rx, whose own rst_n gate holds the
  // port low in the first cycle of reset.
  assign admit.free_valid = unit_rst_n && free_offer;
  assign rdcmd.valid      = rst_n && s3_valid && s3_update.rd_valid;
  assign rdcmd.cmd        = s3_update.rd;
  assign lock.cmd_valid   = rst_n && s3_valid && s3_update.lock_valid;
  assign lock.cmd         = s3_update.lock;
  assign resp.valid       = rst_n && s3_valid && s3_update.resp_valid;
  assign resp.resp        = s3_update.resp;
  assign copy.valid       = rst_n && s3_valid && s3_update.copy_valid;
  assign copy.cmd         = s3_update.copy;

  // Count responses and conflict events
  logic lifetime_answer;

  assign lifetime_answer = s3_valid && s3_update.resp_valid && s3_update.lifetime;

  always_comb begin
    evt.stat_inc = '0;
    if (s3_valid && s3_update.resp_valid) begin
      case (s3_update.resp.status)
        ST_OK:          evt.stat_inc[STAT_RESP_OK] = 1'b1;
        ST_NOT_FOUND:   evt.stat_inc[STAT_RESP_NOT_FOUND] = 1'b1;
        ST_BUSY:        evt.stat_inc[STAT_RESP_BUSY] = 1'b1;
        ST_ERROR:       evt.stat_inc[STAT_RESP_ERROR] = 1'b1;
        ST_TOO_LARGE:   evt.stat_inc[STAT_RESP_TOO_LARGE] = 1'b1;
        ST_UNSUPPORTED: evt.stat_inc[STAT_RESP_UNSUPP] = 1'b1;
        ST_BAD_TABLE:   evt.stat_inc[STAT_RESP_BAD_TABLE] = 1'b1;
        default:        evt.stat_inc[STAT_RESP_MISMATCH] = 1'b1;
      endcase
    end
    evt.stat_inc[STAT_LOCKED_PATH] = s3_valid && s3_update.locked_path;
    evt.stat_inc[STAT_CONFLICT_WAIT] = s3_valid && s3_update.append;
    evt.stat_inc[STAT_LIFETIME_EXPIRED] = lifetime_answer;
    evt.stat_inc[STAT_CACHE_HITS] = s3_valid && s3_update.cache_hit;
    evt.stat_inc[STAT_CACHE_STALE] = s3_valid && s3_update.cache_stale;

    // A request with an error restart that answers anything but ERROR has
    // recovered; one with a failed read that answers ERROR has not, unless
    // its lifetime ended it
    evt.stat_inc[STAT_ERR_RECOVERED] = s3_valid && s3_update.resp_valid &&
        (s3_update.resp.status != ST_ERROR) && (s3_update.ctrl.err_count != '0);
    evt.stat_inc[STAT_ERR_FAILED] = s3_valid && s3_update.resp_valid &&
        (s3_update.resp.status == ST_ERROR) && s3_update.ctrl.err_seen && !s3_update.lifetime;
  end

  // Log an answer at the lifetime limit with the candidate's object address
  assign evt.err_valid = lifetime_answer;
  // verilog_format: off
  assign evt.err = '{
          code: ERR_LIFETIME,
          addr: s3_update.ctrl.candidate ? ADDR_W'({s3_update.data.line_addr, LINE_SHIFT'(0)}) : '0,
          info: '0
      };
  // verilog_format: on

  // Track requests in flight per table. A request leaves the count with its
  // response, not at the free, because the done comes only after the frame
  // has left and a host may read INFLIGHT as soon as it sees the frame. The
  // receive unit counts the keys of a batch from its descriptor snapshot, so
  // their admissions raise no increment here.
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      evt.inflight_inc       <= 1'b0;
      evt.inflight_inc_table <= '0;
    end else begin
      evt.inflight_inc       <= admit_take && !admit.admit.batch.multi;
      evt.inflight_inc_table <= admit.admit.table_id;
    end
  end

  assign evt.inflight_dec = s3_valid && s3_update.resp_valid;
  assign evt.inflight_dec_table = s3_table;

  // Keep the signature of each request for its replay
  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(SIG_W)
  ) u_sig_ram (
      .clk  (clk),
      .we   (admit_take),
      .waddr(admit.admit.ctx),
      .wdata(admit.admit.hash[HASH_W-1-:SIG_W]),
      .re   (replay_load),
      .raddr(replay_load_ctx),
      .rdata(replay_sig)
  );

  // Keep the followers of batch leaders and send their replays
  ukv_ctx_share #(
      .CONTEXTS(NUM_CTX)
  ) u_share (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .follow_valid   (s3_valid && s3_update.share.follow),
      .follow_ctx     (s3_ctx),
      .follow_leader  (s3_update.share.leader),
      .hold_valid     (s3_valid && s3_update.share.hold),
      .hold_ctx       (s3_ctx),
      .start_valid    (s3_valid && s3_update.share.start),
      .first_valid    (s3_valid && s3_update.share.first),
      .first_leader   (s3_ctx),
      .first_good     (s3_update.share.good),
      .taken_valid    (s3_valid && s3_update.share.taken),
      .taken_ctx      (s3_ctx),
      .park_valid     (s3_valid && s3_update.share.park),
      .park_ctx       (s3_ctx),
      .event_set      (share_set),
      .busy           (share_busy),
      .lookup_ctx     (s1_ctx),
      .ahead_valid    (s2_valid && s2_source == SRC_VERDICT && s2_ctrl.phase == PH_SHARE),
      .ahead_ctx      (s2_ctx),
      .lookup_busy    (s1_share_busy),
      .replay_load    (replay_load),
      .replay_load_ctx(replay_load_ctx),
      .replay_valid   (replay_valid),
      .replay_follower(replay_follower),
      .replay_leader  (replay_leader),
      .replay_ready   (replay.ready),
      .held           (share_held),
      .waiting        (share_waiting),
      .replay_pend    (share_replay_pend),
      .parked         (share_parked),
      .count          (share_count),
      .leader_of      (share_leader_of)
  );

  assign replay.valid = rst_n && replay_valid;
  assign replay.follower = replay_follower;
  assign replay.leader = replay_leader;

  // Replay the line as the follower's own first bucket read of a GET
  assign replay.meta = '{
          fresh: 1'b1,
          locked: 1'b0,
          is_put: 1'b0,
          charge: 1'b0,
          cached: 1'b0,
          new_lines: '0,
          sig: replay_sig
      };

endmodule
