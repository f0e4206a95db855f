// Follower bookkeeping checker

module ukv_ctx_share_chk #(
    parameter  int unsigned CONTEXTS = 128,
    localparam int unsigned CW       = $clog2(CONTEXTS),
    localparam int unsigned COUNT_W  = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                follow_valid,
    input logic [      CW-1:0] follow_ctx,
    input logic [      CW-1:0] follow_leader,
    input logic                hold_valid,
    input logic [      CW-1:0] hold_ctx,
    input logic                start_valid,
    input logic                first_valid,
    input logic [      CW-1:0] first_leader,
    input logic                first_good,
    input logic                taken_valid,
    input logic [      CW-1:0] taken_ctx,
    input logic                park_valid,
    input logic [      CW-1:0] park_ctx,
    input logic [CONTEXTS-1:0] event_set,
    input logic [      CW-1:0] lookup_ctx,
    input logic                ahead_valid,
    input logic [      CW-1:0] ahead_ctx,
    input logic                lookup_busy,
    input logic                replay_valid,
    input logic [      CW-1:0] replay_follower,
    input logic [      CW-1:0] replay_leader,
    input logic                replay_ready,
    input logic [CONTEXTS-1:0] held,
    input logic [CONTEXTS-1:0] waiting,
    input logic [CONTEXTS-1:0] parked,
    input logic [ COUNT_W-1:0] count          [CONTEXTS]
);

  typedef enum logic [3:0] {
    ROLE_IDLE,
    ROLE_HELD,
    ROLE_START,    // start event due this cycle
    ROLE_STARTED,
    ROLE_LEADER,   // first read decided
    ROLE_PARKED,
    ROLE_RESUME,   // resume event due this cycle
    ROLE_WAIT,
    ROLE_PEND_Q,   // line shared, replay not yet due
    ROLE_PEND,
    ROLE_SENT,     // replay taken by the validator, decision not yet in S3
    ROLE_TAKEN_Q,  // decrement on its way
    ROLE_REL_Q,    // release on its way
    ROLE_RELEASE   // release event due this cycle
  } role_e;

  // Replays of every other due follower may go first
  localparam int unsigned REPLAY_WAIT = CONTEXTS + 2;
  localparam int unsigned WAIT_W = $clog2(REPLAY_WAIT + 2);

  // Check only after the first reset, because the roles are unknown before it
  logic reset_seen = 1'b0;
  logic active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign active = rst_n && reset_seen;

  // Follow every context through its share role
  role_e               role            [CONTEXTS];
  logic  [     CW-1:0] lead            [CONTEXTS];
  logic  [COUNT_W-1:0] expected_count  [CONTEXTS];
  logic  [COUNT_W-1:0] expected_lookup [CONTEXTS];
  logic  [ WAIT_W-1:0] pend_wait       [CONTEXTS];
  logic                replay_taken;
  logic                ahead_of_lookup;
  logic                taken_of_lookup;
  logic                released_lookup;

  assign replay_taken = replay_valid && replay_ready;

  always_comb begin
    for (int leader = 0; leader < CONTEXTS; leader++) begin
      expected_count[leader]  = '0;
      expected_lookup[leader] = '0;
      for (int index = 0; index < CONTEXTS; index++) begin
        if (lead[index] == CW'(leader)) begin
          if (role[index] inside {ROLE_WAIT, ROLE_PEND_Q, ROLE_PEND, ROLE_SENT, ROLE_TAKEN_Q,
                                  ROLE_REL_Q}) begin
            expected_count[leader] = expected_count[leader] + COUNT_W'(1);
          end
          if (role[index] inside {ROLE_WAIT, ROLE_PEND_Q, ROLE_PEND, ROLE_SENT}) begin
            expected_lookup[leader] = expected_lookup[leader] + COUNT_W'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < CONTEXTS; index++) begin
        role[index] <= ROLE_IDLE;
        lead[index] <= '0;
      end
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        if (hold_valid && hold_ctx == CW'(index)) begin
          role[index] <= ROLE_HELD;
        end else if (follow_valid && follow_ctx == CW'(index)) begin
          role[index] <= ROLE_WAIT;
          lead[index] <= follow_leader;
        end else begin
          case (role[index])
            ROLE_HELD: if (start_valid) role[index] <= ROLE_START;
            ROLE_START: role[index] <= ROLE_STARTED;
            ROLE_STARTED: if (first_valid && first_leader == CW'(index)) role[index] <= ROLE_LEADER;
            ROLE_LEADER: if (park_valid && park_ctx == CW'(index)) role[index] <= ROLE_PARKED;
            ROLE_PARKED: if (expected_count[index] == '0) role[index] <= ROLE_RESUME;
            ROLE_RESUME: role[index] <= ROLE_LEADER;
            ROLE_WAIT:
            if (first_valid && first_leader == lead[index]) begin
              role[index] <= first_good ? ROLE_PEND_Q : ROLE_REL_Q;
            end
            ROLE_PEND_Q: role[index] <= ROLE_PEND;
            ROLE_PEND: if (replay_taken && replay_follower == CW'(index)) role[index] <= ROLE_SENT;
            ROLE_SENT: if (taken_valid && taken_ctx == CW'(index)) role[index] <= ROLE_TAKEN_Q;
            ROLE_TAKEN_Q: role[index] <= ROLE_IDLE;
            ROLE_REL_Q: role[index] <= ROLE_RELEASE;
            ROLE_RELEASE: role[index] <= ROLE_IDLE;
            default: ;
          endcase
        end
      end
    end
  end

  // Count the ready cycles a due replay has waited
  always_ff @(posedge clk) begin
    for (int index = 0; index < CONTEXTS; index++) begin
      if (!rst_n || role[index] != ROLE_PEND) begin
        pend_wait[index] <= '0;
      end else if (replay_ready && pend_wait[index] != '1) begin
        pend_wait[index] <= pend_wait[index] + 1'b1;
      end
    end
  end

  // Take the decisions in S2 and S3 and a release in the cycle after S3 off the lookup
  logic first_q;
  logic first_good_q;
  logic [CW-1:0] first_leader_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b0;
    end else begin
      first_q <= first_valid;
    end
    first_good_q   <= first_good;
    first_leader_q <= first_leader;
  end

  assign ahead_of_lookup = ahead_valid && lead[ahead_ctx] == lookup_ctx &&
      role[ahead_ctx] == ROLE_SENT;
  assign taken_of_lookup = taken_valid && lead[taken_ctx] == lookup_ctx &&
      role[taken_ctx] == ROLE_SENT;
  assign released_lookup = first_q && !first_good_q && first_leader_q == lookup_ctx;

  // Decisions arrive only for the roles that expect them. A leader that was not held is the
  // last key of its batch and has no follower.
  a_share_first_leader :
  assert property (@(posedge clk) disable iff (!active)
      first_valid |-> role[first_leader] == ROLE_STARTED ||
      (role[first_leader] inside {ROLE_IDLE, ROLE_LEADER} && expected_count[first_leader] == '0))
  else
    $error(
        "first read decision of context %0d in role %s", first_leader, role[first_leader].name()
    );

  a_share_follow_held :
  assert property (@(posedge clk) disable iff (!active)
      follow_valid |-> role[follow_leader] == ROLE_HELD && follow_leader != follow_ctx)
  else
    $error("follower %0d names context %0d, which is not a held leader", follow_ctx, follow_leader);

  a_share_taken_sent :
  assert property (@(posedge clk) disable iff (!active)
      taken_valid |-> role[taken_ctx] == ROLE_SENT)
  else $error("replayed verdict of context %0d, which took no replay", taken_ctx);

  a_share_park_leader :
  assert property (@(posedge clk) disable iff (!active)
      park_valid |-> role[park_ctx] == ROLE_LEADER)
  else $error("context %0d parked, which is no leader past its first read", park_ctx);

  a_share_ahead_taken :
  assert property (@(posedge clk) disable iff (!active)
      ahead_valid |=> taken_valid && taken_ctx == $past(
      ahead_ctx
  ))
  else $error("follower decision of context %0d in S2 did not reach S3", $past(ahead_ctx));

  // A replay goes to a follower whose line is due, with its own leader, and is held until taken
  a_share_replay_due :
  assert property (@(posedge clk) disable iff (!active)
      replay_taken |-> role[replay_follower] == ROLE_PEND &&
      replay_leader == lead[replay_follower])
  else
    $error(
        "replay to context %0d with leader %0d, which is not due", replay_follower, replay_leader
    );

  a_share_replay_stable :
  assert property (@(posedge clk) disable iff (!active)
      replay_valid && !replay_ready |=> replay_valid && $stable(
      replay_follower
  ) && $stable(
      replay_leader
  ))
  else $error("replay to context %0d changed before it was taken", $past(replay_follower));

  // A leader's count lookup is busy exactly while a follower of it waits for the line. The
  // context of S1 is not reset, so the lookup is checked once S1 has named a context.
  a_share_lookup :
  assert property (@(posedge clk) disable iff (!active) !$isunknown(
      lookup_ctx
  ) |-> lookup_busy == (!released_lookup && expected_lookup[lookup_ctx] >
                        COUNT_W'(ahead_of_lookup) + COUNT_W'(taken_of_lookup)))
  else
    $error(
        "count lookup of context %0d reads %0d with %0d followers waiting",
        lookup_ctx,
        lookup_busy,
        expected_lookup[lookup_ctx]
    );

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_context
    // Every follower is counted exactly once, so no count goes negative
    a_share_count :
    assert property (@(posedge clk) disable iff (!active) count[index] == expected_count[index])
    else
      $error(
          "leader %0d counts %0d followers, %0d are not served",
          index,
          count[index],
          expected_count[index]
      );

    // A follower waits until its leader's first read is decided, and then takes one replay or
    // one release
    a_share_waiting :
    assert property (@(posedge clk) disable iff (!active)
        waiting[index] == (role[index] inside {ROLE_WAIT, ROLE_PEND_Q, ROLE_REL_Q}))
    else $error("context %0d waiting %0d in role %s", index, waiting[index], role[index].name());

    a_share_replay_wait :
    assert property (@(posedge clk) disable iff (!active) pend_wait[index] <= WAIT_W'(REPLAY_WAIT))
    else $error("replay of context %0d waits %0d ready cycles", index, pend_wait[index]);

    // Share events go exactly to started leaders, resumed leaders and released followers
    a_share_event :
    assert property (@(posedge clk) disable iff (!active)
        event_set[index] == (role[index] inside {ROLE_START, ROLE_RESUME, ROLE_RELEASE}))
    else
      $error(
          "share event of context %0d is %0d in role %s",
          index,
          event_set[index],
          role[index].name()
      );

    a_share_held :
    assert property (@(posedge clk) disable iff (!active) held[index] == (role[index] == ROLE_HELD))
    else $error("context %0d held %0d in role %s", index, held[index], role[index].name());

    a_share_parked :
    assert property (@(posedge clk) disable iff (!active)
        parked[index] == (role[index] == ROLE_PARKED))
    else $error("context %0d parked %0d in role %s", index, parked[index], role[index].name());
  end

endmodule

bind ukv_ctx_share ukv_ctx_share_chk #(
    .CONTEXTS(CONTEXTS)
) u_share_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .follow_valid   (follow_valid),
    .follow_ctx     (follow_ctx),
    .follow_leader  (follow_leader),
    .hold_valid     (hold_valid),
    .hold_ctx       (hold_ctx),
    .start_valid    (start_valid),
    .first_valid    (first_valid),
    .first_leader   (first_leader),
    .first_good     (first_good),
    .taken_valid    (taken_valid),
    .taken_ctx      (taken_ctx),
    .park_valid     (park_valid),
    .park_ctx       (park_ctx),
    .event_set      (event_set),
    .lookup_ctx     (lookup_ctx),
    .ahead_valid    (ahead_valid),
    .ahead_ctx      (ahead_ctx),
    .lookup_busy    (lookup_busy),
    .replay_valid   (replay_valid),
    .replay_follower(replay_follower),
    .replay_leader  (replay_leader),
    .replay_ready   (replay_ready),
    .held           (held),
    .waiting        (waiting),
    .parked         (parked),
    .count          (count)
);
