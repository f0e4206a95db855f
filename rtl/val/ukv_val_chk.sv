// Validator checks

module ukv_val_chk
  import ukv_pkg::*;
  import ukv_val_pkg::*;
#(
    parameter int unsigned LATENCY = 6
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rdval_valid,
    input logic       [         CTX_W-1:0] rdval_ctx,
    input rd_kind_e                        rdval_kind,
    input logic                            rdval_is_put,
    input logic                            rdval_locked,
    input logic                            rdval_charge,
    input logic                            rdval_cached,
    input logic                            rdval_line_valid,
    input logic                            rdval_done,
    input rd_status_e                      rdval_status,
    input logic       [        DATA_W-1:0] rdval_data,
    input logic                            key_req_valid,
    input logic                            key_rsp_valid,
    input cond_t                           key_cond,
    input lock_hold_t [NUM_LOCK_SLOTS-1:0] hold,
    input logic                            replay_valid,
    input logic                            replay_ready,
    input logic       [         CTX_W-1:0] replay_follower,
    input logic       [         CTX_W-1:0] replay_leader,
    input val_meta_t                       replay_meta,
    input logic                            copy_valid,
    input logic                            copy_ready,
    input copy_val_t                       copy_msg,
    input logic                            cand_we,
    input logic       [         CTX_W-1:0] cand_waddr,
    input logic                            cand_re,
    input logic       [         CTX_W-1:0] cand_raddr,
    input logic                            verdict_valid,
    input verdict_t                        verdict,
    input logic                            stat_shared,
    input logic                            stat_fail,
    input logic                            stat_mismatch,
    input logic                            p7_valid,
    input logic                            p7_copy,
    input logic                            p7_cached,
    input logic                            p7_read_ok,
    input logic                            p7_key_match,
    input logic                            p7_sane,
    input logic       [     VERSION_W-1:0] p7_v1,
    input logic       [     VERSION_W-1:0] p7_v2,
    input logic                            p7_rec_ok,
    input logic                            p7_young,
    input verdict_e                        p7_verdict
);

  // The candidate RAM is written at P5, three cycles after the input
  localparam int unsigned CAND_WRITE_STAGE = 3;

  logic             replay_take;
  logic             copy_take;
  logic             in_done;
  logic [CTX_W-1:0] in_ctx;

  assign replay_take = replay_valid && replay_ready;
  assign copy_take = copy_valid && copy_ready;
  assign in_done = (rdval_valid && rdval_done) || replay_take || copy_take;
  assign in_ctx = rdval_valid ? rdval_ctx : replay_take ? replay_follower : copy_msg.ctx;

  // Count cycles since reset so that history before it is ignored
  localparam int unsigned COUNT_W = $clog2(LATENCY + 2);

  logic [COUNT_W-1:0] since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset <= COUNT_W'(LATENCY)) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // Track commands whose line has arrived
  logic [NUM_CTX-1:0] line_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_open <= '0;
    end else if (rdval_valid) begin
      line_open[rdval_ctx] <= rdval_line_valid && !rdval_done;
    end
  end

  // At most one line message per command
  a_one_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_line_valid |-> !line_open[rdval_ctx]);

  // Every done gets exactly one verdict after a fixed latency
  a_done_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_done |-> ##LATENCY verdict_valid &&
      (verdict.ctx == $past(
      rdval_ctx, LATENCY
  )));

  a_verdict_done :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> $past(in_done, LATENCY));

  // Replays and copies take only the cycles that the read engine leaves free, each ready is high
  // only when its message is taken, and every free cycle takes one that waits
  a_replay_free :
  assert property (@(posedge clk) disable iff (!rst_n) replay_ready |-> !rdval_valid && replay_valid);
  a_copy_free :
  assert property (@(posedge clk) disable iff (!rst_n) copy_ready |-> !rdval_valid && copy_valid);
  a_one_spare_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(replay_ready && copy_ready));
  a_spare_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rdval_valid && (since_reset != '0) && (replay_valid || copy_valid) |-> replay_take || copy_take);
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset == '0 |-> !replay_ready && !copy_ready);

  // Hold the outputs low in reset, and the verdict also in the cycle after
  a_idle_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !replay_ready && !copy_ready && !key_req_valid && !verdict_valid);
  a_verdict_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset == '0 |-> !verdict_valid);

  // Replays and copies that both wait are taken in turn
  logic copy_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_turn <= 1'b0;
    end else if (replay_take) begin
      copy_turn <= 1'b1;
    end else if (copy_take) begin
      copy_turn <= 1'b0;
    end
  end

  a_spare_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rdval_valid && (since_reset != '0) && replay_valid && copy_valid |->
      (copy_turn ? copy_take : replay_take));

  // A waiting copy holds its message
  a_copy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid && !copy_ready |=> copy_valid && $stable(
      copy_msg
  ));

  // A waiting replay holds its fields
  a_replay_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid && !replay_ready |=> replay_valid && $stable(
      replay_follower
  ) && $stable(
      replay_leader
  ) && $stable(
      replay_meta
  ));

  // A replay stands for a GET's first bucket read, of another context
  a_replay_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid |-> !replay_meta.locked && !replay_meta.is_put && !replay_meta.charge);
  a_replay_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid |-> replay_follower != replay_leader);

  // One verdict per accepted replay, under the follower's context, and one count
  a_replay_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_take |-> ##LATENCY verdict_valid && (verdict.ctx == $past(
      replay_follower, LATENCY
  )));
  a_shared_count :
  assert property (@(posedge clk) disable iff (!rst_n) stat_shared == (verdict_valid && $past(
      replay_take, LATENCY
  )));

  // Never read and write one candidate entry in the same cycle
  a_cand_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_we && cand_re |-> cand_waddr != cand_raddr);

  a_verdict_known :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> !$isunknown(verdict));

  // The key read answers in the next cycle
  a_key_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) key_req_valid |=> key_rsp_valid);

  // Find the slots that link the object of the context's own lock
  logic  [  NUM_LOCK_SLOTS-1:0] hold_hit;
  logic  [     LINE_ADDR_W-1:0] hold_line;
  slot_t [SLOTS_PER_BUCKET-1:0] rdval_slots;
  logic  [SLOTS_PER_BUCKET-1:0] hold_match;

  assign rdval_slots = rdval_data;

  always_comb begin
    hold_line = '0;
    for (int slot = 0; slot < NUM_LOCK_SLOTS; slot++) begin
      hold_hit[slot] = hold[slot].valid && (hold[slot].ctx == rdval_ctx);
      if (hold_hit[slot]) begin
        hold_line = hold[slot].line_addr;
      end
    end
    for (int slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
      hold_match[slot] = (|hold_hit) && rdval_line_valid &&
          (rdval_slots[slot].line_addr == hold_line);
    end
  end

  // Keep each context's candidate line as the validator should hold it
  logic  [          DATA_W-1:0] line_store   [NUM_CTX];
  logic  [         NUM_CTX-1:0] line_known;
  slot_t [SLOTS_PER_BUCKET-1:0] leader_slots;
  logic  [SLOTS_PER_BUCKET-1:0] leader_mask;
  cand_t                        leader_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_known <= '0;
    end else if (rdval_valid && rdval_line_valid && (rdval_status == RS_OK) &&
                 (rdval_kind == RD_BUCKET) && !rdval_locked) begin
      line_known[rdval_ctx] <= 1'b1;
    end else if (replay_take) begin
      line_known[replay_follower] <= line_known[replay_leader];
    end
  end

  always_ff @(posedge clk) begin
    if (rdval_valid && rdval_line_valid && (rdval_status == RS_OK) &&
        (rdval_kind == RD_BUCKET) && !rdval_locked) begin
      line_store[rdval_ctx] <= rdval_data;
    end else if (replay_take) begin
      line_store[replay_follower] <= line_store[replay_leader];
    end
  end

  // Decide the leader's line for the follower's signature
  assign leader_slots = line_store[replay_leader];

  always_comb begin
    leader_first = '0;
    for (int slot = SLOTS_PER_BUCKET - 1; slot >= 0; slot--) begin
      leader_mask[slot] = (leader_slots[slot].sig == replay_meta.sig) &&
          (leader_slots[slot].lines != '0) && (leader_slots[slot].lines <= OBJ_LINES_W'(OBJ_MAX_LINES));
      if (leader_mask[slot]) begin
        leader_first = '{
            line_addr: leader_slots[slot].line_addr,
            lines: leader_slots[slot].lines
        };
      end
    end
  end

  a_replay_line_known :
  assert property (@(posedge clk) disable iff (!rst_n) replay_take |-> line_known[replay_leader]);

  // Judge a copy's line 0 by the header rules, all but the key
  typedef struct packed {
    logic                   copied;
    logic                   header_ok;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [OBJ_LINES_W-1:0] slot_lines;
    logic [VERSION_W-1:0]   version;
    logic [VALUE_LEN_W-1:0] value_len;
  } copy_seen_t;

  logic [15:0] copy_value_len;
  logic [17:0] copy_value_end;
  logic        copy_header_ok;

  assign copy_value_len = copy_msg.data[8*OBJ_VALUE_LEN_OFFSET+:16];
  assign copy_value_end = 18'(copy_value_len) + 18'(OBJ_VALUE_OFFSET);
  assign copy_header_ok = copy_msg.copied && copy_msg.data[8*OBJ_FLAGS_OFFSET+OBJ_FLAG_LIVE] &&
      !copy_msg.data[0] && (copy_value_len != '0) && (copy_value_len <= 16'(VALUE_MAX_BYTES)) &&
      (copy_value_end <= 18'(copy_msg.slot_lines) * 18'(LINE_BYTES)) &&
      ((copy_value_end + 18'(LINE_BYTES - 1)) / 18'(LINE_BYTES) == 18'(copy_msg.copy_lines));

  // Carry the kind of each done message to its verdict
  rd_kind_e                          verdict_kind  [LATENCY];
  logic                              verdict_put   [LATENCY];
  logic                              verdict_lock  [LATENCY];
  logic       [SLOTS_PER_BUCKET-1:0] verdict_match [LATENCY];
  logic                              verdict_replay[LATENCY];
  logic                              replay_found  [LATENCY];
  cand_t                             replay_first  [LATENCY];
  logic                              verdict_copy  [LATENCY];
  logic                              verdict_cached[LATENCY];
  copy_seen_t                        copy_sent     [LATENCY];

  always_ff @(posedge clk) begin
    verdict_kind[0] <= rdval_valid ? rdval_kind : copy_take ? RD_OBJECT : RD_BUCKET;
    verdict_put[0] <= rdval_valid ? rdval_is_put : replay_take && replay_meta.is_put;
    verdict_lock[0] <= rdval_valid ? rdval_locked : replay_take && replay_meta.locked;
    verdict_match[0] <= hold_match;
    verdict_replay[0] <= replay_take;
    replay_found[0] <= |leader_mask;
    replay_first[0] <= leader_first;
    verdict_copy[0] <= copy_take;
    verdict_cached[0] <= rdval_valid && rdval_kind == RD_VERSION && rdval_cached;
    copy_sent[0] <= '{
        copied: copy_msg.copied,
        header_ok: copy_header_ok,
        line_addr: copy_msg.line_addr,
        slot_lines: copy_msg.slot_lines,
        version: copy_msg.data[VERSION_W-1:0],
        value_len: copy_msg.data[8*OBJ_VALUE_LEN_OFFSET+:VALUE_LEN_W]
    };
    for (int stage = 1; stage < LATENCY; stage++) begin
      verdict_kind[stage] <= verdict_kind[stage-1];
      verdict_put[stage] <= verdict_put[stage-1];
      verdict_lock[stage] <= verdict_lock[stage-1];
      verdict_match[stage] <= verdict_match[stage-1];
      verdict_replay[stage] <= verdict_replay[stage-1];
      replay_found[stage] <= replay_found[stage-1];
      replay_first[stage] <= replay_first[stage-1];
      verdict_copy[stage] <= verdict_copy[stage-1];
      verdict_cached[stage] <= verdict_cached[stage-1];
      copy_sent[stage] <= copy_sent[stage-1];
    end
  end

  // Each copy gets one verdict under its context: VD_OBJECT_OK with the copy's object when the
  // header passes, and VD_STALE otherwise
  logic       held_verdict;
  copy_seen_t copy_out;

  assign held_verdict = verdict_copy[LATENCY-1] || verdict_cached[LATENCY-1];
  assign copy_out = copy_sent[LATENCY-1];

  a_copy_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_take |-> ##LATENCY verdict_valid && verdict.ctx == $past(
      copy_msg.ctx, LATENCY
  ) && verdict.verdict inside {VD_OBJECT_OK, VD_STALE});
  a_copy_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_copy[LATENCY-1] && verdict.verdict == VD_OBJECT_OK |->
      copy_out.header_ok && verdict.line_addr == copy_out.line_addr &&
      verdict.lines == copy_out.slot_lines && verdict.version == copy_out.version &&
      verdict.value_len == copy_out.value_len);
  a_copy_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_copy[LATENCY-1] && !copy_out.header_ok |->
      verdict.verdict == VD_STALE);

  // A cached re-read hits or goes stale, never to a retry, the locked path or an error
  a_cached_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_cached[LATENCY-1] |->
      verdict.verdict inside {VD_HIT, VD_STALE, VD_STALE_ERR});

  // A failed read ends in VD_ERROR, or VD_STALE_ERR for a cached re-read, and passes on nothing of
  // its data
  a_failed_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_done && (rdval_status != RS_OK) |-> ##LATENCY
      verdict.verdict == (verdict_cached[LATENCY-1] ? VD_STALE_ERR : VD_ERROR) &&
      verdict.line_addr == '0 && verdict.lines == '0 && verdict.version == '0 &&
      verdict.value_len == '0 && !verdict.clean);

  // A copy or cached re-read counts no failed attempt or key mismatch and keeps the attempt count
  logic [ATTEMPT_W-1:0] attempt_seen[NUM_CTX];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        attempt_seen[ctx] <= '0;
      end
    end else if (verdict_valid) begin
      attempt_seen[verdict.ctx] <= verdict.attempt;
    end
  end

  a_held_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && held_verdict |-> !stat_fail && !stat_mismatch &&
      verdict.attempt == attempt_seen[verdict.ctx]);

  // Only the version re-read of an unlocked, uncached object read can be clean, and only with its
  // own even version
  logic [VERSION_W-1:0] line_second[NUM_CTX];

  always_ff @(posedge clk) begin
    if (rdval_valid && rdval_line_valid && rdval_kind == RD_VERSION) begin
      line_second[rdval_ctx] <= rdval_data[VERSION_W-1:0];
    end
  end

  a_clean_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.clean |-> verdict.verdict == VD_HIT &&
      verdict_kind[LATENCY-1] == RD_VERSION && !verdict_lock[LATENCY-1] && !held_verdict &&
      !verdict_replay[LATENCY-1] && !verdict.version[0] &&
      verdict.version == line_second[verdict.ctx]);

  // A replay is decided as the follower's own bucket read of the leader's line would be
  a_replay_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_replay[LATENCY-1] |->
      (replay_found[LATENCY-1] ? (verdict.verdict == VD_CANDIDATE &&
      verdict.line_addr == replay_first[LATENCY-1].line_addr &&
      verdict.lines == replay_first[LATENCY-1].lines) :
      verdict.verdict == VD_NOT_FOUND) && verdict.value_len == '0);

  logic                        put_line0;
  logic                        open_line0;
  logic                        locked_bucket;
  logic [SLOTS_PER_BUCKET-1:0] match;
  logic [SLOTS_PER_BUCKET-1:0] below_slot;

  assign put_line0 = verdict_put[LATENCY-1] && verdict_kind[LATENCY-1] == RD_LINE0;
  assign open_line0 = put_line0 && !verdict_lock[LATENCY-1];
  assign locked_bucket = verdict_lock[LATENCY-1] && verdict_kind[LATENCY-1] == RD_BUCKET;
  assign match = verdict_match[LATENCY-1];
  assign below_slot = (SLOTS_PER_BUCKET'(1) << verdict.slot) - 1'b1;

  // Keep the condition and first version of each context's latest line
  // The key record answers one cycle after the line, and no message of the context follows
  // before its verdict. A copy reads the key record of its own context in a cycle without a read
  // message, so its context and version are taken from the copy then.
  logic [    CTX_W-1:0] key_ctx;
  logic [VERSION_W-1:0] key_version;
  logic                 line_delete     [NUM_CTX];
  logic                 line_conditional[NUM_CTX];
  logic [VERSION_W-1:0] line_expected   [NUM_CTX];
  logic [VERSION_W-1:0] line_first      [NUM_CTX];

  always_ff @(posedge clk) begin
    key_ctx     <= rdval_valid ? rdval_ctx : copy_msg.ctx;
    key_version <= rdval_valid ? rdval_data[VERSION_W-1:0] : copy_msg.data[VERSION_W-1:0];
    if (key_rsp_valid) begin
      line_delete[key_ctx]      <= key_cond.is_delete;
      line_conditional[key_ctx] <= key_cond.conditional;
      line_expected[key_ctx]    <= key_cond.expected;
      line_first[key_ctx]       <= key_version;
    end
  end

  logic                 conditional;
  logic [VERSION_W-1:0] expected;
  logic [VERSION_W-1:0] first;

  assign conditional = line_conditional[verdict.ctx];
  assign expected = line_expected[verdict.ctx];
  assign first = line_first[verdict.ctx];

  // A mismatch comes from a conditional writer's unlocked first line with an even version
  a_mismatch_first_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_MISMATCH |-> open_line0 && conditional &&
      !first[0] && first != expected && verdict.version == first);

  // A DELETE writes no object, so it is never too large
  a_delete_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_TOO_LARGE |-> !line_delete[verdict.ctx]);

  // A conditional CAS compares with s when s equals e, and with e when s is odd
  a_cond_cas_version :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_OBJECT_OK && open_line0 && conditional |->
      (first[0] ? verdict.version == expected : verdict.version == first && first == expected));

  // A locked bucket read comes whole and never reaches the candidate RAM
  a_locked_bucket_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_line_valid && rdval_kind == RD_BUCKET && rdval_locked |-> rdval_done);
  a_locked_bucket_no_cand :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_kind == RD_BUCKET && rdval_locked |-> ##CAND_WRITE_STAGE !cand_we);
  a_hold_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_kind == RD_BUCKET && rdval_locked |-> $onehot0(
      hold_hit
  ));

  // The locked bucket verdict names the lowest slot that links the held object
  a_delete_slot_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_CHECK_OK && verdict_kind[LATENCY-1] == RD_BUCKET |->
      verdict_lock[LATENCY-1] && match[verdict.slot] && (match & below_slot) == '0);
  a_delete_slot_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_CHECK_FAIL && verdict_kind[LATENCY-1] == RD_BUCKET |->
      verdict_lock[LATENCY-1] && match == '0);
  a_locked_bucket_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && locked_bucket |-> verdict.verdict inside {VD_CHECK_OK, VD_CHECK_FAIL, VD_ERROR});

  // Keep BUSY to a PUT's first-line read and the locked path to GETs
  a_busy_put_line0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_BUSY |-> put_line0);
  a_no_put_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_FALLBACK |-> !verdict_put[LATENCY-1]);

  // Failed reads of each kind
  c_error_bucket :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_ERROR && verdict_kind[LATENCY-1] == RD_BUCKET);
  c_error_object :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_ERROR && verdict_kind[LATENCY-1] == RD_OBJECT);
  c_error_version :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_ERROR && verdict_kind[LATENCY-1] == RD_VERSION);
  c_error_line0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_ERROR && verdict_kind[LATENCY-1] == RD_LINE0);

  // PUT that finds its object not live before the lock, and one out of attempts
  c_put_not_live :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_RETRY && put_line0);
  c_put_busy :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_valid && verdict.verdict == VD_BUSY);

  // Conditional outcomes at the first line
  c_mismatch_line0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_MISMATCH);
  c_cas_expected :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_OBJECT_OK && open_line0 && conditional && first[0]);

  // DELETE's bucket read under the lock, with and without its slot
  c_delete_slot_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && locked_bucket && verdict.verdict == VD_CHECK_OK);
  c_delete_slot_missing :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && locked_bucket && verdict.verdict == VD_CHECK_FAIL);

  // Replays found and not found, and a replay waiting behind a line
  c_replay_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_replay[LATENCY-1] && verdict.verdict == VD_CANDIDATE);
  c_replay_not_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_replay[LATENCY-1] && verdict.verdict == VD_NOT_FOUND);
  c_replay_waits :
  cover property (@(posedge clk) disable iff (!rst_n) replay_valid && rdval_valid);

  // Charged bucket read
  c_charge :
  cover property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_done && rdval_kind == RD_BUCKET && rdval_charge);

  // Copies taken, and copies that wait behind a replay or a read message
  c_copy_taken :
  cover property (@(posedge clk) disable iff (!rst_n) copy_take);
  c_copy_wait_replay :
  cover property (@(posedge clk) disable iff (!rst_n)
      copy_valid && !copy_ready && (since_reset != '0) && (replay_take || rdval_valid));

  // Stale copies: nothing copied, another key under the same hash, a bad header
  c_copy_stale_nocopy :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_copy[LATENCY-1] && !copy_out.copied && verdict.verdict == VD_STALE);
  c_copy_stale_key :
  cover property (@(posedge clk) disable iff (!rst_n)
      p7_valid && p7_copy && p7_read_ok && !p7_key_match && p7_verdict == VD_STALE);
  c_copy_stale_header :
  cover property (@(posedge clk) disable iff (!rst_n)
      p7_valid && p7_copy && p7_read_ok && p7_key_match && !p7_sane &&
      p7_verdict == VD_STALE);

  // Cached re-reads: hit, hit under a read-only record, stale by version, by age, by a failed read
  logic p7_versions_ok;

  assign p7_versions_ok = (p7_v2 == p7_v1 && !p7_v1[0]) || p7_rec_ok;

  c_cached_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
      p7_valid && p7_cached && p7_verdict == VD_HIT && !p7_rec_ok);
  c_cached_hit_excused :
  cover property (@(posedge clk) disable iff (!rst_n)
      p7_valid && p7_cached && p7_verdict == VD_HIT && p7_rec_ok);
  c_cached_stale_version :
  cover property (@(posedge clk) disable iff (!rst_n)
      p7_valid && p7_cached && p7_read_ok && p7_young && !p7_versions_ok && p7_verdict == VD_STALE);
  c_cached_stale_lifetime :
  cover property (@(posedge clk) disable iff (!rst_n)
      p7_valid && p7_cached && p7_read_ok && !p7_young && p7_versions_ok && p7_verdict == VD_STALE);
  c_cached_stale_err :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_cached[LATENCY-1] && verdict.verdict == VD_STALE_ERR);

  // Per-context state is written late, so a context sends nothing until its verdict is out
  // A replay or a copy counts as its context's message here.
  for (genvar gap = 1; gap <= LATENCY; gap++) begin : g_gap
    a_quiet_after_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rdval_valid || replay_take || copy_take) && (since_reset >= COUNT_W'(gap)) && $past(
        in_done, gap
    ) |-> in_ctx != $past(
        in_ctx, gap
    ));
  end

endmodule

bind ukv_val ukv_val_chk u_val_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rdval_valid     (rdval.valid),
    .rdval_ctx       (rdval.msg.ctx),
    .rdval_kind      (rdval.msg.kind),
    .rdval_is_put    (rdval.msg.meta.is_put),
    .rdval_locked    (rdval.msg.meta.locked),
    .rdval_charge    (rdval.msg.meta.charge),
    .rdval_cached    (rdval.msg.meta.cached),
    .rdval_line_valid(rdval.msg.line_valid),
    .rdval_done      (rdval.msg.done),
    .rdval_status    (rdval.msg.status),
    .rdval_data      (rdval.msg.data),
    .key_req_valid   (key_rd.req_valid),
    .key_rsp_valid   (key_rd.rsp_valid),
    .key_cond        (p3_cond),
    .hold            (lockrec.hold),
    .replay_valid    (replay.valid),
    .replay_ready    (replay.ready),
    .replay_follower (replay.follower),
    .replay_leader   (replay.leader),
    .replay_meta     (replay.meta),
    .copy_valid      (cacheval.valid),
    .copy_ready      (cacheval.ready),
    .copy_msg        (cacheval.msg),
    .cand_we         (cand_we),
    .cand_waddr      (p5_msg.ctx),
    .cand_re         (p4_valid && p4_msg.done),
    .cand_raddr      (cand_raddr),
    .verdict_valid   (verdict.valid),
    .verdict         (verdict.verdict),
    .stat_shared     (evt.stat_inc[STAT_BUCKET_SHARED]),
    .stat_fail       (evt.stat_inc[STAT_ATTEMPT_FAIL]),
    .stat_mismatch   (evt.stat_inc[STAT_KEY_MISMATCH]),
    .p7_valid        (p7_valid),
    .p7_copy         (p7_copy),
    .p7_cached       (p7_msg.kind == RD_VERSION && p7_msg.meta.cached),
    .p7_read_ok      (p7_read_ok),
    .p7_key_match    (p7_res.key_match),
    .p7_sane         (p7_res.sane),
    .p7_v1           (p7_res.v1),
    .p7_v2           (p7_res.v2),
    .p7_rec_ok       (p7_rec_ok),
    .p7_young        (p7_young),
    .p7_verdict      (p7_verdict.verdict)
);
