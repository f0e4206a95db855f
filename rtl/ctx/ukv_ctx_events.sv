// Event input buffers and arbitration

module ukv_ctx_events
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sources, at most one event per context at a time
    input logic                  admit_valid,
    input logic      [CTX_W-1:0] admit_ctx,
    input logic                  verdict_valid,
    input verdict_t              verdict,
    input logic                  lock_valid,
    input lock_evt_t             lock_evt,
    input logic                  done_valid,
    input logic      [CTX_W-1:0] done_ctx,
    input logic                  expire_valid,
    input logic      [CTX_W-1:0] expire_ctx,
    input logic                  wake_valid,
    input logic      [CTX_W-1:0] wake_ctx,

    // Share events of batch keys, several in a cycle. They are never taken directly, which
    // keeps them off the arrival paths.
    input logic [NUM_CTX-1:0] share_set,

    // Conflict index of each context, and of an admission as it arrives
    input logic [CONFLICT_W-1:0] ctx_entry  [NUM_CTX],
    input logic [CONFLICT_W-1:0] admit_entry,

    // Next event for stage S0, taken whenever S0 is ready
    output logic                     pick_valid,
    output logic    [     CTX_W-1:0] pick_ctx,
    output logic    [CONFLICT_W-1:0] pick_entry,
    output source_e                  pick_source,
    input  logic                     ready,

    // Payload read as the event leaves S0, data one cycle later
    input  logic                  read_valid,
    input  logic      [CTX_W-1:0] read_ctx,
    output verdict_t              verdict_data,
    output lock_evt_t             lock_data,

    output logic [NUM_CTX-1:0] pend_admit,
    output logic [NUM_CTX-1:0] pend_verdict,
    output logic [NUM_CTX-1:0] pend_lock,
    output logic [NUM_CTX-1:0] pend_done,
    output logic [NUM_CTX-1:0] pend_expire,
    output logic [NUM_CTX-1:0] pend_wake,
    output logic [NUM_CTX-1:0] pend_share
);

  localparam int unsigned VERDICT_W = $bits(verdict_t);
  localparam int unsigned LOCK_EVT_W = $bits(lock_evt_t);

  // The pick works on groups of contexts: a group is picked among the groups
  // with a pending bit, which are kept in flops, and a context within every
  // group at the same time, so that no priority chain spans all contexts
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUPS = NUM_CTX / GROUP_SIZE;
  localparam int unsigned LOCAL_W = $clog2(GROUP_SIZE);
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  logic    [   NUM_CTX-1:0] pend_other;
  logic    [    GROUPS-1:0] group_other_q;
  logic    [    GROUPS-1:0] group_wake_q;
  logic    [    GROUPS-1:0] group_above_q;
  logic    [GROUP_SIZE-1:0] local_above_q      [GROUPS];

  // Picks within each group
  logic    [GROUP_SIZE-1:0] local_other        [GROUPS];
  logic    [GROUP_SIZE-1:0] local_below        [GROUPS];
  logic    [GROUP_SIZE-1:0] local_wake         [GROUPS];
  logic    [   LOCAL_W-1:0] local_wake_index   [GROUPS];
  logic    [   LOCAL_W-1:0] local_other_index  [GROUPS];
  logic    [CONFLICT_W-1:0] local_wake_entry   [GROUPS];
  logic    [CONFLICT_W-1:0] local_other_entry  [GROUPS];
  source_e                  local_source       [GROUPS];

  // Pick of a group
  logic    [    GROUPS-1:0] group_other_above;
  logic    [    GROUPS-1:0] group_other_grant;
  logic    [    GROUPS-1:0] group_other_below;
  logic    [    GROUPS-1:0] group_wake_grant;
  logic    [   GROUP_W-1:0] wake_group_index;
  logic    [   GROUP_W-1:0] other_group_index;
  logic    [     CTX_W-1:0] wake_ctx_pick;
  logic    [     CTX_W-1:0] other_ctx_pick;
  logic    [CONFLICT_W-1:0] wake_entry;
  logic    [CONFLICT_W-1:0] other_entry;
  source_e                  other_source;
  logic                     wake_pick_valid;
  logic                     other_pick_valid;
  logic                     queued_ctx_valid;
  logic    [     CTX_W-1:0] rest_ctx;
  logic    [CONFLICT_W-1:0] rest_entry;
  source_e                  rest_source;

  // Takes and the next pending state
  logic                     order_first;
  logic                     order_take;
  logic                     other_take;
  logic    [    GROUPS-1:0] wake_take;
  logic    [    GROUPS-1:0] rotate_take;
  logic    [   NUM_CTX-1:0] order_hit;
  logic    [   NUM_CTX-1:0] clear;
  logic    [   NUM_CTX-1:0] set_admit;
  logic    [   NUM_CTX-1:0] set_fallback;
  logic    [   NUM_CTX-1:0] set_plain;
  logic    [   NUM_CTX-1:0] set_lock;
  logic    [   NUM_CTX-1:0] set_done;
  logic    [   NUM_CTX-1:0] set_expire;
  logic    [   NUM_CTX-1:0] set_wake;
  logic    [   NUM_CTX-1:0] set_other;
  logic    [    GROUPS-1:0] group_other_next;
  logic    [    GROUPS-1:0] group_wake_next;
  logic    [   NUM_CTX-1:0] pend_admit_next;
  logic    [   NUM_CTX-1:0] pend_lock_next;
  logic    [   NUM_CTX-1:0] pend_done_next;
  logic    [   NUM_CTX-1:0] pend_expire_next;
  logic    [   NUM_CTX-1:0] pend_wake_next;
  logic    [   NUM_CTX-1:0] pend_share_next;

  // Arrival queue of admissions and fallbacks
  logic                     verdict_fallback;
  logic                     order_push_admit;
  logic                     order_push_verdict;
  logic    [   NUM_CTX-1:0] pend_fallback;
  logic    [   NUM_CTX-1:0] pend_fallback_next;
  logic    [   NUM_CTX-1:0] pend_plain;
  logic    [   NUM_CTX-1:0] pend_plain_next;
  logic                     order_valid;
  logic    [     CTX_W-1:0] order_ctx;
  logic                     order_pick;
  logic                     order_turn_q;
  logic    [   NUM_CTX-1:0] order_clear;

  logic                     direct_valid;
  logic                     pick_direct;
  logic    [     CTX_W-1:0] direct_ctx;
  logic    [CONFLICT_W-1:0] direct_entry;
  logic    [CONFLICT_W-1:0] verdict_entry;
  logic    [CONFLICT_W-1:0] lock_entry;
  logic    [CONFLICT_W-1:0] done_entry;
  logic    [CONFLICT_W-1:0] expire_entry;
  source_e                  direct_source;
  logic                     direct_take;
  logic    [ VERDICT_W-1:0] verdict_rdata;
  logic    [LOCK_EVT_W-1:0] lock_rdata;

  // Hold the payloads until the event is picked
  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(VERDICT_W)
  ) u_verdict_ram (
      .clk  (clk),
      .we   (verdict_valid),
      .waddr(verdict.ctx),
      .wdata(verdict),
      .re   (read_valid),
      .raddr(read_ctx),
      .rdata(verdict_rdata)
  );

  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(LOCK_EVT_W)
  ) u_lock_ram (
      .clk  (clk),
      .we   (lock_valid),
      .waddr(lock_evt.ctx),
      .wdata(lock_evt),
      .re   (read_valid),
      .raddr(read_ctx),
      .rdata(lock_rdata)
  );

  assign verdict_data = verdict_t'(verdict_rdata);
  assign lock_data = lock_evt_t'(lock_rdata);

  // For each bit of a vector, whether a lower bit is set
  function automatic logic [GROUPS-1:0] below_group(input logic [GROUPS-1:0] bits);
    logic [GROUPS-1:0] below;
    below = '0;
    for (int index = 1; index < GROUPS; index++) begin
      below[index] = below[index-1] | bits[index-1];
    end
    return below;
  endfunction

  function automatic logic [GROUP_SIZE-1:0] below_local(input logic [GROUP_SIZE-1:0] bits);
    logic [GROUP_SIZE-1:0] below;
    below = '0;
    for (int index = 1; index < GROUP_SIZE; index++) begin
      below[index] = below[index-1] | bits[index-1];
    end
    return below;
  endfunction

  // Admissions and fallbacks wait in the arrival queue, so only the other
  // verdicts, lock events, dones and expiries rotate
  assign pend_other   = pend_plain | pend_lock | pend_done | pend_expire | pend_share;
  assign pend_verdict = pend_fallback | pend_plain;

  // Pick within every group: the lowest wake-up, and the other sources in
  // turn from the place after the group's last grant. A context has at most
  // one pending event, so its grant names its source.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [GROUP_SIZE-1:0] other;
    logic [GROUP_SIZE-1:0] wake;
    logic [GROUP_SIZE-1:0] above;
    logic [GROUP_SIZE-1:0] from;

    assign other              = pend_other[group*GROUP_SIZE+:GROUP_SIZE];
    assign wake               = pend_wake[group*GROUP_SIZE+:GROUP_SIZE];
    assign above              = other & local_above_q[group];
    assign from               = (above != '0) ? above : other;

    assign local_below[group] = below_local(from);
    assign local_other[group] = from & ~local_below[group];
    assign local_wake[group]  = wake & ~below_local(wake);

    // Encode the wake-up and the other pick apart
    always_comb begin
      local_wake_index[group]  = '0;
      local_other_index[group] = '0;
      local_wake_entry[group]  = '0;
      local_other_entry[group] = '0;
      local_source[group]      = SRC_EXPIRY;
      for (int index = 0; index < GROUP_SIZE; index++) begin
        if (local_wake[group][index]) begin
          local_wake_index[group] = local_wake_index[group] | LOCAL_W'(index);
          local_wake_entry[group] = local_wake_entry[group] | ctx_entry[group*GROUP_SIZE+index];
        end
        if (local_other[group][index]) begin
          local_other_index[group] = local_other_index[group] | LOCAL_W'(index);
          local_other_entry[group] = local_other_entry[group] | ctx_entry[group*GROUP_SIZE+index];
        end
      end
      if ((local_other[group] & pend_plain[group*GROUP_SIZE+:GROUP_SIZE]) != '0) begin
        local_source[group] = SRC_VERDICT;
      end else if ((local_other[group] & pend_lock[group*GROUP_SIZE+:GROUP_SIZE]) != '0) begin
        local_source[group] = SRC_LOCK;
      end else if ((local_other[group] & pend_done[group*GROUP_SIZE+:GROUP_SIZE]) != '0) begin
        local_source[group] = SRC_DONE;
      end else if ((local_other[group] & pend_share[group*GROUP_SIZE+:GROUP_SIZE]) != '0) begin
        local_source[group] = SRC_SHARE;
      end
    end
  end

  // Pick a group: a wake-up first (lowest group), then the other sources in
  // turn from the group after the last one granted
  assign wake_pick_valid = group_wake_q != '0;
  assign other_pick_valid = group_other_q != '0;
  assign group_other_above = group_other_q & group_above_q;
  assign group_other_below = below_group(
      (group_other_above != '0) ? group_other_above : group_other_q
  );
  assign group_other_grant = ((group_other_above != '0) ? group_other_above : group_other_q) &
      ~group_other_below;
  assign group_wake_grant = group_wake_q & ~below_group(group_wake_q);

  // Select the wake-up and the rotating pick apart, so that the wake-up flag
  // steers only the last select
  always_comb begin
    logic [$bits(source_e)-1:0] source_bits;
    logic [LOCAL_W-1:0] wake_local;
    logic [LOCAL_W-1:0] other_local;
    wake_group_index  = '0;
    other_group_index = '0;
    wake_local        = '0;
    other_local       = '0;
    wake_entry        = '0;
    other_entry       = '0;
    source_bits       = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_wake_grant[group]) begin
        wake_group_index = wake_group_index | GROUP_W'(group);
        wake_local       = wake_local | local_wake_index[group];
        wake_entry       = wake_entry | local_wake_entry[group];
      end
      if (group_other_grant[group]) begin
        other_group_index = other_group_index | GROUP_W'(group);
        other_local       = other_local | local_other_index[group];
        other_entry       = other_entry | local_other_entry[group];
        source_bits       = source_bits | local_source[group];
      end
    end
    wake_ctx_pick  = CTX_W'({wake_group_index, wake_local});
    other_ctx_pick = CTX_W'({other_group_index, other_local});
    other_source   = source_e'(source_bits);
  end

  // Keep admissions and fallbacks in arrival order, so that requests that
  // meet on a conflict entry are decided in the order they came. No other
  // verdict joins or takes an entry, so those rotate.
  assign verdict_fallback = verdict.verdict == VD_FALLBACK;
  assign order_push_admit = admit_valid && !(direct_take && direct_source == SRC_ADMIT);
  assign order_push_verdict = verdict_valid && verdict_fallback &&
      !(direct_take && direct_source == SRC_VERDICT);

  ukv_ctx_order u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_arrive (admit_valid),
      .first_ctx    (admit_ctx),
      .second_arrive(verdict_valid && verdict_fallback),
      .second_ctx   (verdict.ctx),
      .pop          (order_pick),
      .direct       (pick_direct),
      .ready        (ready),
      .head_valid   (order_valid),
      .head_ctx     (order_ctx)
  );

  // Share the cycles between the queue and the rotation when both wait,
  // after any wake-up
  assign order_first = order_valid && (!other_pick_valid || order_turn_q);
  assign order_pick = !wake_pick_valid && order_first;
  assign queued_ctx_valid = wake_pick_valid || other_pick_valid || order_valid;

  // Look up the conflict index of every arriving event at once. The
  // arrivals' priority then selects among the results instead of steering
  // one lookup, which kept a select of the ports ahead of a 128-way mux.
  assign verdict_entry = ctx_entry[verdict.ctx];
  assign lock_entry    = ctx_entry[lock_evt.ctx];
  assign done_entry    = ctx_entry[done_ctx];
  assign expire_entry  = ctx_entry[expire_ctx];

  // Choose an arriving event, in the order of one context's events
  always_comb begin
    direct_valid  = 1'b1;
    direct_ctx    = admit_ctx;
    direct_entry  = admit_entry;
    direct_source = SRC_ADMIT;
    if (admit_valid) begin
      direct_source = SRC_ADMIT;
    end else if (verdict_valid) begin
      direct_ctx    = verdict.ctx;
      direct_entry  = verdict_entry;
      direct_source = SRC_VERDICT;
    end else if (lock_valid) begin
      direct_ctx    = lock_evt.ctx;
      direct_entry  = lock_entry;
      direct_source = SRC_LOCK;
    end else if (done_valid) begin
      direct_ctx    = done_ctx;
      direct_entry  = done_entry;
      direct_source = SRC_DONE;
    end else if (expire_valid) begin
      direct_ctx    = expire_ctx;
      direct_entry  = expire_entry;
      direct_source = SRC_EXPIRY;
    end else begin
      direct_valid = 1'b0;
    end
  end

  // Hand the arriving event to S0 when no pending bit is set. It skips its
  // pending bit, and a verdict or lock payload is written in time for the S0 read.
  // This take and those below use the ready of S0 without pick_valid, which
  // each pick implies, to keep the arriving events off the paths to the pick state.
  assign pick_direct = !queued_ctx_valid && direct_valid;
  assign direct_take = ready && pick_direct;

  assign pick_valid  = queued_ctx_valid || direct_valid;

  // Pick the queue head, the rotating pick or an arriving event as if no
  // wake-up waited, then let a wake-up override them. A direct admission
  // takes its entry from the port, because its conflict index is written in
  // this cycle.
  always_comb begin
    if (order_first) begin
      rest_ctx    = order_ctx;
      rest_source = pend_admit[order_ctx] ? SRC_ADMIT : SRC_VERDICT;
      rest_entry  = ctx_entry[order_ctx];
    end else if (other_pick_valid) begin
      rest_ctx    = other_ctx_pick;
      rest_source = other_source;
      rest_entry  = other_entry;
    end else begin
      rest_ctx    = direct_ctx;
      rest_source = direct_source;
      rest_entry  = direct_entry;
    end
    if (wake_pick_valid) begin
      pick_ctx    = wake_ctx_pick;
      pick_source = SRC_WAKE;
      pick_entry  = wake_entry;
    end else begin
      pick_ctx    = rest_ctx;
      pick_source = rest_source;
      pick_entry  = rest_entry;
    end
  end

  // Take the pick of the queue, of a group's wake-up or of a group's rotation
  assign order_take  = ready && order_pick;
  assign other_take  = ready && !wake_pick_valid && other_pick_valid && !order_first;
  assign wake_take   = ready ? group_wake_grant : '0;
  assign rotate_take = other_take ? group_other_grant : '0;

  always_comb begin
    order_hit = '0;
    order_hit[order_ctx] = 1'b1;
  end

  assign order_clear = order_take ? order_hit : '0;

  // Clear the pending bit of a taken pick, in every source because a context
  // has one pending event
  for (genvar group = 0; group < GROUPS; group++) begin : g_clear
    assign clear[group*GROUP_SIZE+:GROUP_SIZE] =
        (wake_take[group] ? local_wake[group] : '0) |
        (rotate_take[group] ? local_other[group] : '0) |
        order_clear[group*GROUP_SIZE+:GROUP_SIZE];
  end

  // Set the pending bit of an arriving event that is not taken directly
  always_comb begin
    set_admit    = '0;
    set_fallback = '0;
    set_plain    = '0;
    set_lock     = '0;
    set_done     = '0;
    set_expire   = '0;
    set_wake     = '0;
    if (order_push_admit) begin
      set_admit[admit_ctx] = 1'b1;
    end
    if (order_push_verdict) begin
      set_fallback[verdict.ctx] = 1'b1;
    end
    if (verdict_valid && !verdict_fallback && !(direct_take && direct_source == SRC_VERDICT)) begin
      set_plain[verdict.ctx] = 1'b1;
    end
    if (lock_valid && !(direct_take && direct_source == SRC_LOCK)) begin
      set_lock[lock_evt.ctx] = 1'b1;
    end
    if (done_valid && !(direct_take && direct_source == SRC_DONE)) begin
      set_done[done_ctx] = 1'b1;
    end
    if (expire_valid && !(direct_take && direct_source == SRC_EXPIRY)) begin
      set_expire[expire_ctx] = 1'b1;
    end
    if (wake_valid) begin
      set_wake[wake_ctx] = 1'b1;
    end
  end

  assign set_other          = set_plain | set_lock | set_done | set_expire | share_set;

  assign pend_admit_next    = (pend_admit & ~clear) | set_admit;
  assign pend_fallback_next = (pend_fallback & ~clear) | set_fallback;
  assign pend_plain_next    = (pend_plain & ~clear) | set_plain;
  assign pend_lock_next     = (pend_lock & ~clear) | set_lock;
  assign pend_done_next     = (pend_done & ~clear) | set_done;
  assign pend_expire_next   = (pend_expire & ~clear) | set_expire;
  assign pend_wake_next     = (pend_wake & ~clear) | set_wake;
  assign pend_share_next    = (pend_share & ~clear) | share_set;

  // Form the next group flags for each take of the cycle, without its clear
  // bits, and let the take select among them last. The grant settles late,
  // after the group priority and the wake-up flag that reaches every group.
  for (genvar group = 0; group < GROUPS; group++) begin : g_next
    logic [GROUP_SIZE-1:0] other;
    logic [GROUP_SIZE-1:0] wake;
    logic [GROUP_SIZE-1:0] order_local;
    logic                  other_set;
    logic                  wake_set;
    logic                  other_keep;
    logic                  other_after_wake;
    logic                  other_after_rotate;
    logic                  other_after_order;
    logic                  wake_keep;
    logic                  wake_after_wake;
    logic                  wake_after_rotate;
    logic                  wake_after_order;

    assign other              = pend_other[group*GROUP_SIZE+:GROUP_SIZE];
    assign wake               = pend_wake[group*GROUP_SIZE+:GROUP_SIZE];
    assign order_local        = order_hit[group*GROUP_SIZE+:GROUP_SIZE];
    assign other_set          = set_other[group*GROUP_SIZE+:GROUP_SIZE] != '0;
    assign wake_set           = set_wake[group*GROUP_SIZE+:GROUP_SIZE] != '0;

    assign other_keep         = other_set || (other != '0);
    assign other_after_wake   = other_set || ((other & ~local_wake[group]) != '0);
    assign other_after_rotate = other_set || ((other & ~local_other[group]) != '0);
    assign other_after_order  = other_set || ((other & ~order_local) != '0);
    assign wake_keep          = wake_set || (wake != '0);
    assign wake_after_wake    = wake_set || ((wake & ~local_wake[group]) != '0);
    assign wake_after_rotate  = wake_set || ((wake & ~local_other[group]) != '0);
    assign wake_after_order   = wake_set || ((wake & ~order_local) != '0);

    always_comb begin
      if (wake_take[group]) begin
        group_other_next[group] = other_after_wake;
        group_wake_next[group]  = wake_after_wake;
      end else if (rotate_take[group]) begin
        group_other_next[group] = other_after_rotate;
        group_wake_next[group]  = wake_after_rotate;
      end else if (order_take) begin
        group_other_next[group] = other_after_order;
        group_wake_next[group]  = wake_after_order;
      end else begin
        group_other_next[group] = other_keep;
        group_wake_next[group]  = wake_keep;
      end
    end
  end

  // Keep the pending bits, the pending groups and the places after the last
  // grants, which are the lower set bits of the picked vectors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_admit    <= '0;
      pend_fallback <= '0;
      pend_plain    <= '0;
      pend_lock     <= '0;
      pend_done     <= '0;
      pend_expire   <= '0;
      pend_wake     <= '0;
      pend_share    <= '0;
      group_other_q <= '0;
      group_wake_q  <= '0;
      group_above_q <= '1;
      order_turn_q  <= 1'b1;
      for (int group = 0; group < GROUPS; group++) begin
        local_above_q[group] <= '1;
      end
    end else begin
      pend_admit    <= pend_admit_next;
      pend_fallback <= pend_fallback_next;
      pend_plain    <= pend_plain_next;
      pend_lock     <= pend_lock_next;
      pend_done     <= pend_done_next;
      pend_expire   <= pend_expire_next;
      pend_wake     <= pend_wake_next;
      pend_share    <= pend_share_next;
      group_other_q <= group_other_next;
      group_wake_q  <= group_wake_next;
      if (order_take) begin
        order_turn_q <= 1'b0;
      end else if (other_take) begin
        order_turn_q  <= 1'b1;
        group_above_q <= group_other_below;
        for (int group = 0; group < GROUPS; group++) begin
          if (group_other_grant[group]) begin
            local_above_q[group] <= local_below[group];
          end
        end
      end
    end
  end

endmodule
