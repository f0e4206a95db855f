// Follower bookkeeping formal harness

module ukv_ctx_share_formal #(
    parameter  int unsigned CONTEXTS = 4,
    localparam int unsigned CW       = $clog2(CONTEXTS),
    localparam int unsigned COUNT_W  = 3
) (
    input logic          clk,
    input logic          rst_n,
    input logic          in_valid,
    input logic [   2:0] in_kind,
    input logic [CW-1:0] in_ctx,
    input logic [CW-1:0] in_leader,
    input logic          in_flag,
    input logic          replay_ready
);

  // Events entering S1
  localparam logic [2:0] EV_HOLD = 3'd0;  // admission of a leader that is not the last key
  localparam logic [2:0] EV_FOLLOW = 3'd1;  // admission of a follower, in_flag for the last key
  localparam logic [2:0] EV_LAST = 3'd2;  // last admission of a batch that is no follower
  localparam logic [2:0] EV_FIRST = 3'd3;  // leader's first bucket verdict, in_flag when good
  localparam logic [2:0] EV_TAKE = 3'd4;  // follower's replayed verdict
  localparam logic [2:0] EV_STEP = 3'd5;  // leader's bucket read, in_flag when it frees instead

  // Context roles as the bookkeeping must see them
  localparam logic [3:0] R_IDLE = 4'd0;
  localparam logic [3:0] R_HELD = 4'd1;
  localparam logic [3:0] R_START = 4'd2;  // start event due this cycle
  localparam logic [3:0] R_STARTED = 4'd3;
  localparam logic [3:0] R_LEADER = 4'd4;  // first read decided
  localparam logic [3:0] R_PARKED = 4'd5;
  localparam logic [3:0] R_RESUME = 4'd6;  // resume event due this cycle
  localparam logic [3:0] R_WAIT = 4'd7;
  localparam logic [3:0] R_PEND_Q = 4'd8;  // line shared, replay not yet due
  localparam logic [3:0] R_PEND = 4'd9;
  localparam logic [3:0] R_SENT = 4'd10;
  localparam logic [3:0] R_DECIDE = 4'd11;
  localparam logic [3:0] R_TAKEN_Q = 4'd12;  // decrement on its way
  localparam logic [3:0] R_REL_Q = 4'd13;  // release on its way
  localparam logic [3:0] R_RELEASE = 4'd14;  // release event due this cycle

  logic [CONTEXTS-1:0] event_set;
  logic [CONTEXTS-1:0] busy;
  logic                lookup_busy;
  logic                replay_load;
  logic [      CW-1:0] replay_load_ctx;
  logic                replay_valid;
  logic [      CW-1:0] replay_follower;
  logic [      CW-1:0] replay_leader;
  logic [CONTEXTS-1:0] held;
  logic [CONTEXTS-1:0] waiting;
  logic [CONTEXTS-1:0] replay_pend;
  logic [CONTEXTS-1:0] parked;
  logic [ COUNT_W-1:0] count           [CONTEXTS];
  logic [      CW-1:0] leader_of       [CONTEXTS];

  // Pipeline stages S2 and S3 of the events
  logic                s2_valid;
  logic [         2:0] s2_kind;
  logic [      CW-1:0] s2_ctx;
  logic [      CW-1:0] s2_leader;
  logic                s2_flag;
  logic                s2_busy;
  logic                s3_valid;
  logic [         2:0] s3_kind;
  logic [      CW-1:0] s3_ctx;
  logic [      CW-1:0] s3_leader;
  logic                s3_flag;
  logic                s3_busy;

  ukv_ctx_share #(
      .CONTEXTS(CONTEXTS)
  ) u_share (
      .clk            (clk),
      .rst_n          (rst_n),
      .follow_valid   (s3_valid && s3_kind == EV_FOLLOW),
      .follow_ctx     (s3_ctx),
      .follow_leader  (s3_leader),
      .hold_valid     (s3_valid && s3_kind == EV_HOLD),
      .hold_ctx       (s3_ctx),
      .start_valid    (s3_valid && (s3_kind == EV_LAST || (s3_kind == EV_FOLLOW && s3_flag))),
      .first_valid    (s3_valid && s3_kind == EV_FIRST),
      .first_leader   (s3_ctx),
      .first_good     (s3_flag),
      .taken_valid    (s3_valid && s3_kind == EV_TAKE),
      .taken_ctx      (s3_ctx),
      .park_valid     (s3_valid && s3_kind == EV_STEP && s3_busy),
      .park_ctx       (s3_ctx),
      .event_set      (event_set),
      .busy           (busy),
      .lookup_ctx     (in_ctx),
      .ahead_valid    (s2_valid && s2_kind == EV_TAKE),
      .ahead_ctx      (s2_ctx),
      .lookup_busy    (lookup_busy),
      .replay_load    (replay_load),
      .replay_load_ctx(replay_load_ctx),
      .replay_valid   (replay_valid),
      .replay_follower(replay_follower),
      .replay_leader  (replay_leader),
      .replay_ready   (replay_ready),
      .held           (held),
      .waiting        (waiting),
      .replay_pend    (replay_pend),
      .parked         (parked),
      .count          (count),
      .leader_of      (leader_of)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Advance the event pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s2_valid <= in_valid;
      s3_valid <= s2_valid;
    end
    s2_kind   <= in_kind;
    s2_ctx    <= in_ctx;
    s2_leader <= in_leader;
    s2_flag   <= in_flag;
    s2_busy   <= lookup_busy;
    s3_kind   <= s2_kind;
    s3_ctx    <= s2_ctx;
    s3_leader <= s2_leader;
    s3_flag   <= s2_flag;
    s3_busy   <= s2_busy;
  end

  // Follow every context through its share role
  logic [3:0] role[CONTEXTS];
  logic [CW-1:0] lead[CONTEXTS];
  logic [COUNT_W-1:0] expected_count[CONTEXTS];
  logic [CONTEXTS-1:0] follows_active;
  logic [CONTEXTS-1:0] follows_waiting;
  logic replay_taken;
  logic s3_step_free;

  assign replay_taken = replay_valid && replay_ready;
  assign s3_step_free = s3_valid && s3_kind == EV_STEP && !s3_busy;

  always_comb begin
    for (int leader = 0; leader < CONTEXTS; leader++) begin
      expected_count[leader]  = '0;
      follows_active[leader]  = 1'b0;
      follows_waiting[leader] = 1'b0;
      for (int index = 0; index < CONTEXTS; index++) begin
        if (lead[index] == CW'(leader)) begin
          if (role[index] inside {R_WAIT, R_PEND_Q, R_PEND, R_SENT, R_DECIDE, R_TAKEN_Q, R_REL_Q}) begin
            expected_count[leader] = expected_count[leader] + COUNT_W'(1);
          end
          if (role[index] inside {R_WAIT, R_PEND_Q, R_PEND, R_SENT, R_DECIDE}) begin
            follows_active[leader] = 1'b1;
          end
          if (role[index] inside {R_WAIT, R_PEND_Q, R_PEND, R_SENT}) begin
            follows_waiting[leader] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < CONTEXTS; index++) begin
        role[index] <= R_IDLE;
        lead[index] <= '0;
      end
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        case (role[index])
          R_HELD:
          if (s3_valid && (s3_kind == EV_LAST || (s3_kind == EV_FOLLOW && s3_flag))) begin
            role[index] <= R_START;
          end
          R_START: role[index] <= R_STARTED;
          R_STARTED:
          if (s3_valid && s3_kind == EV_FIRST && s3_ctx == CW'(index)) begin
            role[index] <= R_LEADER;
          end
          R_LEADER:
          if (s3_valid && s3_kind == EV_STEP && s3_ctx == CW'(index)) begin
            role[index] <= s3_busy ? R_PARKED : (s3_flag ? R_IDLE : R_LEADER);
          end
          R_PARKED: if (expected_count[index] == '0) role[index] <= R_RESUME;
          R_RESUME: role[index] <= R_LEADER;
          R_WAIT:
          if (s3_valid && s3_kind == EV_FIRST && s3_ctx == lead[index]) begin
            role[index] <= s3_flag ? R_PEND_Q : R_REL_Q;
          end
          R_PEND_Q: role[index] <= R_PEND;
          R_PEND: if (replay_taken && replay_follower == CW'(index)) role[index] <= R_SENT;
          R_SENT:
          if (in_valid && in_kind == EV_TAKE && in_ctx == CW'(index)) begin
            role[index] <= R_DECIDE;
          end
          R_DECIDE:
          if (s3_valid && s3_kind == EV_TAKE && s3_ctx == CW'(index)) begin
            role[index] <= R_TAKEN_Q;
          end
          R_TAKEN_Q: role[index] <= R_IDLE;
          R_REL_Q: role[index] <= R_RELEASE;
          R_RELEASE: role[index] <= R_IDLE;
          default:
          if (s3_valid && s3_kind == EV_HOLD && s3_ctx == CW'(index)) begin
            role[index] <= R_HELD;
          end else if (s3_valid && s3_kind == EV_FOLLOW && s3_ctx == CW'(index)) begin
            role[index] <= R_WAIT;
            lead[index] <= s3_leader;
          end
        endcase
      end
    end
  end

  // Leaders of the batch being admitted, as S1 sees them
  logic [CONTEXTS-1:0] batch_leaders;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_leaders <= '0;
    end else if (in_valid && (in_kind == EV_LAST || (in_kind == EV_FOLLOW && in_flag))) begin
      batch_leaders <= '0;
    end else if (in_valid && in_kind == EV_HOLD) begin
      batch_leaders <= batch_leaders | (CONTEXTS'(1) << in_ctx);
    end
  end

  // Count the ready cycles a due replay or resume has waited
  logic [3:0] pend_wait[CONTEXTS];

  always_ff @(posedge clk) begin
    for (int index = 0; index < CONTEXTS; index++) begin
      if (!rst_n || role[index] != R_PEND) begin
        pend_wait[index] <= '0;
      end else if (replay_ready && pend_wait[index] != '1) begin
        pend_wait[index] <= pend_wait[index] + 4'd1;
      end
    end
  end

  // Environment: events enter S1 only as the context pipeline decides them
  logic in_busy_ctx;

  assign in_busy_ctx = (s2_valid && s2_ctx == in_ctx) || (s3_valid && s3_ctx == in_ctx);

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (in_valid) begin
      assume (!in_busy_ctx);
      case (in_kind)
        EV_HOLD:  assume (role[in_ctx] == R_IDLE);
        EV_FOLLOW: begin
          assume (role[in_ctx] == R_IDLE);
          assume (batch_leaders[in_leader] && in_leader != in_ctx);
        end
        EV_LAST:  ;
        EV_FIRST: assume (role[in_ctx] inside {R_STARTED, R_IDLE});
        EV_TAKE:  assume (role[in_ctx] == R_SENT);
        EV_STEP:  assume (role[in_ctx] == R_LEADER);
        default:  assume (1'b0);
      endcase
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      for (int index = 0; index < CONTEXTS; index++) begin
        // Every follower of a leader is counted, each exactly once, and no count goes negative
        assert (count[index] == expected_count[index]);

        // A follower waits, takes one replay or one release, and is never lost on the way
        assert (waiting[index] == (role[index] inside {R_WAIT, R_PEND_Q, R_REL_Q}));
        if (role[index] inside {R_WAIT, R_PEND_Q, R_PEND, R_SENT, R_DECIDE, R_TAKEN_Q, R_REL_Q}) begin
          assert (leader_of[index] == lead[index]);
        end
        if (role[index] inside {R_IDLE, R_WAIT, R_PEND_Q, R_SENT, R_DECIDE, R_TAKEN_Q}) begin
          assert (!replay_pend[index]);
        end
        assert (pend_wait[index] <= 4'(CONTEXTS + 2));

        // Share events go exactly to started leaders, resumed leaders and released followers
        assert (event_set[index] == (role[index] inside {R_START, R_RESUME, R_RELEASE}));
        assert (held[index] == (role[index] == R_HELD));
        assert (parked[index] == (role[index] == R_PARKED));
      end

      // A replay goes to a follower whose line is due, with its own leader
      if (replay_taken) begin
        assert (role[replay_follower] == R_PEND);
        assert (replay_leader == lead[replay_follower]);
      end

      // The count lookup of a leader is busy exactly while a follower of it waits
      if (in_valid && in_kind == EV_STEP) begin
        assert (lookup_busy == follows_waiting[in_ctx]);
      end

      // A leader never sends a bucket read or is freed while a follower of it waits
      if (s3_step_free) begin
        assert (!follows_active[s3_ctx]);
      end
    end
  end

  // Replay handshake
  always_ff @(posedge clk) begin
    if (started && rst_n && $past(rst_n) && $past(replay_valid && !replay_ready)) begin
      assert (replay_valid);
      assert (replay_follower == $past(replay_follower));
      assert (replay_leader == $past(replay_leader));
    end
  end

  // Reachability
  logic resumed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resumed <= 1'b0;
    end else if (role[0] == R_RESUME) begin
      resumed <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (role[0] == R_PARKED && role[1] == R_TAKEN_Q && role[2] == R_SENT);
      cover (role[3] == R_RELEASE && role[2] == R_RELEASE);
      cover (s3_step_free && s3_flag && s3_ctx == CW'(0) && resumed);
      cover (replay_valid && !replay_ready && role[1] == R_PEND && role[2] == R_PEND);
    end
  end

endmodule
