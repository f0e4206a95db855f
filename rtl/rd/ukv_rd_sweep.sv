// Completion timeout sweep

module ukv_rd_sweep
  import ukv_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [       31:0] timeout,
    input logic [STAMP_W-1:0] now,

    // Allocations, which make a visit in flight stale
    input logic                   alloc_valid,
    input logic [READ_SLOT_W-1:0] alloc_slot,

    // Send stamps
    input logic                   sent_valid,
    input logic [READ_SLOT_W-1:0] sent_slot,

    // Malformed completions, stamped when no send notice takes the port
    input  logic                   mark_valid,
    input  logic [READ_SLOT_W-1:0] mark_slot,
    output logic                   mark_stamped,

    // Slot lookup
    output logic [READ_SLOT_W-1:0] lookup_slot,
    input  logic                   lookup_pending,
    input  logic                   lookup_sent,
    input  logic                   lookup_quarantined,
    input  logic                   lookup_malformed,
    input  logic                   lookup_restamp,

    // Slots the completion path holds this cycle
    input logic                   busy_valid[3],
    input logic [READ_SLOT_W-1:0] busy_slot [3],
    input logic                   log_busy,

    // Actions
    output logic                   timeout_valid,
    output logic [READ_SLOT_W-1:0] timeout_slot,
    output logic                   release_valid,
    output logic [READ_SLOT_W-1:0] release_slot,
    output logic                   restamp_valid,
    output logic [READ_SLOT_W-1:0] restamp_slot
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned HALF_W = STAMP_W / 2;

  logic [READ_SLOT_W-1:0] cursor;
  logic [    STAMP_W-1:0] stamp;
  logic                   stage_valid     [STAGES];
  logic [READ_SLOT_W-1:0] stage_slot      [STAGES];
  logic                   stage_dirty     [STAGES];
  logic [    STAMP_W-1:0] limit;
  logic [      STAMP_W:0] limit_twice;
  logic [     HALF_W-1:0] age_low;
  logic [     HALF_W-1:0] age_high;
  logic [     HALF_W-1:0] age_high_borrow;
  logic                   borrow;
  logic [     HALF_W-1:0] age_high_sel;
  logic                   over_once;
  logic                   over_twice;
  logic                   busy;
  logic                   stamp_we;
  logic [READ_SLOT_W-1:0] stamp_slot;

  // Stamp a slot when its read is sent, and again when a malformed completion quarantines it,
  // so that its quarantine counts from the completion. Send notices go first.
  assign mark_stamped = mark_valid && !sent_valid;
  assign restamp_valid = stage_valid[STAGES-1] && lookup_restamp && !sent_valid && !mark_valid;
  assign restamp_slot = stage_slot[STAGES-1];
  assign stamp_we = sent_valid || mark_valid || restamp_valid;
  assign stamp_slot = sent_valid ? sent_slot : mark_valid ? mark_slot : restamp_slot;

  // Read the stamp of one slot per cycle. Each slot is visited every 256 cycles.
  ukv_ram_1r1w #(
      .DEPTH(NUM_READ_SLOTS),
      .WIDTH(STAMP_W)
  ) u_stamp (
      .clk  (clk),
      .we   (stamp_we),
      .waddr(stamp_slot),
      .wdata(now),
      .re   (1'b1),
      .raddr(cursor),
      .rdata(stamp)
  );

  // Register the limits, which change only under host control
  always_ff @(posedge clk) begin
    limit       <= timeout;
    limit_twice <= {timeout, 1'b0};
  end

  // Advance the visit pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor <= '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_valid[stage] <= 1'b0;
      end
    end else begin
      cursor         <= cursor + 1'b1;
      stage_valid[0] <= 1'b1;
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_valid[stage] <= stage_valid[stage-1];
      end
    end
  end

  // Mark a visit stale when its slot is allocated or stamped after the read
  always_ff @(posedge clk) begin
    stage_slot[0] <= cursor;
    stage_dirty[0] <= (alloc_valid && (alloc_slot == cursor)) ||
        (stamp_we && (stamp_slot == cursor));
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_slot[stage] <= stage_slot[stage-1];
      stage_dirty[stage] <= stage_dirty[stage-1] ||
          (alloc_valid && (alloc_slot == stage_slot[stage-1])) ||
          (stamp_we && (stamp_slot == stage_slot[stage-1]));
    end
  end

  // Subtract in halves, with both outcomes of the upper half ready for the borrow, so that no
  // carry runs through all 32 bits in one cycle
  always_ff @(posedge clk) begin
    {borrow, age_low} <= {1'b0, now[HALF_W-1:0]} - {1'b0, stamp[HALF_W-1:0]};
    age_high          <= now[STAMP_W-1:HALF_W] - stamp[STAMP_W-1:HALF_W];
    age_high_borrow   <= now[STAMP_W-1:HALF_W] + ~stamp[STAMP_W-1:HALF_W];
  end

  // Compare against one and two timeout periods, half by half
  assign age_high_sel = borrow ? age_high_borrow : age_high;

  always_ff @(posedge clk) begin
    over_once <= (age_high_sel > limit[STAMP_W-1:HALF_W]) ||
        ((age_high_sel == limit[STAMP_W-1:HALF_W]) && (age_low > limit[HALF_W-1:0]));
    over_twice <= ({1'b0, age_high_sel} > limit_twice[STAMP_W:HALF_W]) ||
        (({1'b0, age_high_sel} == limit_twice[STAMP_W:HALF_W]) &&
         (age_low > limit_twice[HALF_W-1:0]));
  end

  // Skip a slot that the completion path holds. The next round visits it again.
  always_comb begin
    busy = log_busy;
    for (int index = 0; index < 3; index++) begin
      if (busy_valid[index] && (busy_slot[index] == stage_slot[STAGES-1])) begin
        busy = 1'b1;
      end
    end
  end

  assign lookup_slot = stage_slot[STAGES-1];
  assign timeout_valid = stage_valid[STAGES-1] && !stage_dirty[STAGES-1] && over_once &&
      lookup_pending && lookup_sent && !busy;
  assign timeout_slot = stage_slot[STAGES-1];
  // Free a malformed slot one period after its stamp, and a timed-out one two after its send
  assign release_valid = stage_valid[STAGES-1] && !stage_dirty[STAGES-1] && lookup_quarantined &&
      !lookup_restamp && (lookup_malformed ? over_once : over_twice);
  assign release_slot = stage_slot[STAGES-1];

endmodule
