// Batch follower bookkeeping

module ukv_ctx_share #(
    parameter  int unsigned CONTEXTS = 128,
    localparam int unsigned CW       = $clog2(CONTEXTS),
    localparam int unsigned COUNT_W  = 3
) (
    input logic clk,
    input logic rst_n,

    // Decisions leaving stage S3
    input logic          follow_valid,
    input logic [CW-1:0] follow_ctx,
    input logic [CW-1:0] follow_leader,
    input logic          hold_valid,
    input logic [CW-1:0] hold_ctx,
    input logic          start_valid,
    input logic          first_valid,
    input logic [CW-1:0] first_leader,
    input logic          first_good,
    input logic          taken_valid,
    input logic [CW-1:0] taken_ctx,
    input logic          park_valid,
    input logic [CW-1:0] park_ctx,

    // Contexts whose share event becomes pending in the next cycle
    output logic [CONTEXTS-1:0] event_set,

    // Leaders with a follower that has not taken the line or been released
    output logic [CONTEXTS-1:0] busy,

    // Busy lookup for the event in S1, with the follower decisions of the events ahead of it
    // in S2 and S3 and of the last cycle counted as done
    input  logic [CW-1:0] lookup_ctx,
    input  logic          ahead_valid,
    input  logic [CW-1:0] ahead_ctx,
    output logic          lookup_busy,

    // Replay path, loaded one cycle ahead of its valid
    output logic          replay_load,
    output logic [CW-1:0] replay_load_ctx,
    output logic          replay_valid,
    output logic [CW-1:0] replay_follower,
    output logic [CW-1:0] replay_leader,
    input  logic          replay_ready,

    // Bookkeeping state
    output logic [CONTEXTS-1:0] held,
    output logic [CONTEXTS-1:0] waiting,
    output logic [CONTEXTS-1:0] replay_pend,
    output logic [CONTEXTS-1:0] parked,
    output logic [ COUNT_W-1:0] count      [CONTEXTS],
    output logic [      CW-1:0] leader_of  [CONTEXTS]
);

  logic                first_q;
  logic                first_good_q;
  logic [      CW-1:0] first_leader_q;
  logic                taken_q;
  logic [      CW-1:0] taken_leader_q;
  logic [CONTEXTS-1:0] match;
  logic [CONTEXTS-1:0] resume;
  logic [CONTEXTS-1:0] pick;
  logic [      CW-1:0] pick_ctx;
  logic                load;

  // Register the decisions that reach the records of other contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b0;
      taken_q <= 1'b0;
    end else begin
      first_q <= first_valid;
      taken_q <= taken_valid;
    end
  end

  always_ff @(posedge clk) begin
    first_leader_q <= first_leader;
    first_good_q   <= first_good;
    taken_leader_q <= leader_of[taken_ctx];
  end

  // Match the waiting followers against the leader of a first verdict, from registers alone
  always_comb begin
    for (int index = 0; index < CONTEXTS; index++) begin
      match[index]  = first_q && waiting[index] && (leader_of[index] == first_leader_q);
      resume[index] = parked[index] && (count[index] == '0);
      busy[index]   = count[index] != '0;
    end
  end

  // Look up a leader's count less the decrements still on their way. A count never drops
  // below those decrements, because each belongs to a follower it counts.
  logic [COUNT_W-1:0] lookup_count;
  logic [COUNT_W-1:0] lookup_due;
  logic               lookup_released;

  assign lookup_count = count[lookup_ctx];
  assign lookup_due = COUNT_W'(taken_q && taken_leader_q == lookup_ctx) +
      COUNT_W'(taken_valid && leader_of[taken_ctx] == lookup_ctx) +
      COUNT_W'(ahead_valid && leader_of[ahead_ctx] == lookup_ctx);
  assign lookup_released = first_q && !first_good_q && first_leader_q == lookup_ctx;
  assign lookup_busy = !lookup_released && (lookup_count > lookup_due);

  // Pick the lowest follower due for a replay, first within groups of 8 and then among the
  // groups, so that no priority chain spans all contexts
  localparam int unsigned GROUP_SIZE = (CONTEXTS < 8) ? CONTEXTS : 8;
  localparam int unsigned GROUPS = CONTEXTS / GROUP_SIZE;

  logic [GROUPS-1:0] group_any;
  logic [    CW-1:0] local_pick   [GROUPS];
  logic              pick_valid_q;
  logic [    CW-1:0] pick_ctx_q;
  logic              pick_take;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group]  = replay_pend[group*GROUP_SIZE+:GROUP_SIZE] != '0;
      local_pick[group] = CW'(group * GROUP_SIZE);
      for (int index = GROUP_SIZE - 1; index >= 0; index--) begin
        if (replay_pend[group*GROUP_SIZE+index]) begin
          local_pick[group] = CW'(group * GROUP_SIZE + index);
        end
      end
    end
    pick_ctx = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        pick_ctx = local_pick[group];
      end
    end
    pick = (replay_pend != '0) ? CONTEXTS'(1) << pick_ctx : '0;
  end

  // Register the pick, then load the replay from it. The leader lookup and the signature read
  // sit behind the pick register, out of the pick's priority logic.
  assign load = pick_valid_q && (!replay_valid || replay_ready);
  assign pick_take = !pick_valid_q || load;
  assign replay_load = load;
  assign replay_load_ctx = pick_ctx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      replay_valid <= 1'b0;
    end else begin
      if (pick_take) begin
        pick_valid_q <= replay_pend != '0;
      end
      if (!replay_valid || replay_ready) begin
        replay_valid <= pick_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      pick_ctx_q <= pick_ctx;
    end
    if (load) begin
      replay_follower <= pick_ctx_q;
      replay_leader   <= leader_of[pick_ctx_q];
    end
  end

  // Keep the followers' leaders
  always_ff @(posedge clk) begin
    if (follow_valid) begin
      leader_of[follow_ctx] <= follow_leader;
    end
  end

  // Update the followers, leaders and pending events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= '0;
      waiting     <= '0;
      replay_pend <= '0;
      parked      <= '0;
      event_set   <= '0;
      for (int index = 0; index < CONTEXTS; index++) begin
        count[index] <= '0;
      end
    end else begin
      event_set <= (start_valid ? held : '0) | (first_good_q ? '0 : match) | resume;
      held <= (start_valid ? '0 : held) | (hold_valid ? CONTEXTS'(1) << hold_ctx : '0);
      waiting <= (waiting & ~match) | (follow_valid ? CONTEXTS'(1) << follow_ctx : '0);
      replay_pend <= (replay_pend & ~(pick_take ? pick : '0)) | (first_good_q ? match : '0);
      parked <= (parked & ~resume) | (park_valid ? CONTEXTS'(1) << park_ctx : '0);

      // A released leader drops its whole count at once
      for (int index = 0; index < CONTEXTS; index++) begin
        if (first_q && !first_good_q && first_leader_q == CW'(index)) begin
          count[index] <= '0;
        end else begin
          count[index] <= count[index] +
              COUNT_W'(follow_valid && follow_leader == CW'(index)) -
              COUNT_W'(taken_q && taken_leader_q == CW'(index));
        end
      end
    end
  end

endmodule
