// Completion timeout sweep

module ukv_rd_sweep
  import ukv_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [       31:0] timeout,
    input logic [STAMP_W-1:0] now,

    // Issue stamps
    input logic                   alloc_valid,
    input logic [READ_SLOT_W-1:0] alloc_slot,

    // Slot lookup
    output logic [READ_SLOT_W-1:0] lookup_slot,
    input  logic                   lookup_pending,
    input  logic                   lookup_quarantined,

    // Slots the completion path holds this cycle
    input logic                   busy_valid[3],
    input logic [READ_SLOT_W-1:0] busy_slot [3],
    input logic                   log_busy,

    // Actions
    output logic                   timeout_valid,
    output logic [READ_SLOT_W-1:0] timeout_slot,
    output logic                   release_valid,
    output logic [READ_SLOT_W-1:0] release_slot
);

  localparam int unsigned STAGES = 3;

  logic [READ_SLOT_W-1:0] cursor;
  logic [    STAMP_W-1:0] stamp;
  logic                   stage_valid[STAGES];
  logic [READ_SLOT_W-1:0] stage_slot [STAGES];
  logic                   stage_dirty[STAGES];
  logic [    STAMP_W-1:0] age;
  logic                   over_once;
  logic                   over_twice;
  logic                   busy;

  // Read the stamp of one slot per cycle. Each slot is visited every 256 cycles, so a timeout is
  // reported 1 to 259 cycles past cpl_timeout (later if a visit is skipped), and quarantine ends
  // at the first visit past twice cpl_timeout from the issue.
  ukv_ram_1r1w #(
      .DEPTH(NUM_READ_SLOTS),
      .WIDTH(STAMP_W)
  ) u_stamp (
      .clk  (clk),
      .we   (alloc_valid),
      .waddr(alloc_slot),
      .wdata(now),
      .re   (1'b1),
      .raddr(cursor),
      .rdata(stamp)
  );

  // Mark a visit stale when its slot is allocated before the action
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

  always_ff @(posedge clk) begin
    stage_slot[0]  <= cursor;
    stage_dirty[0] <= alloc_valid && (alloc_slot == cursor);
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_slot[stage] <= stage_slot[stage-1];
      stage_dirty[stage] <= stage_dirty[stage-1] ||
          (alloc_valid && (alloc_slot == stage_slot[stage-1]));
    end
  end

  // Age the slot, then compare against one and two timeout periods
  always_ff @(posedge clk) begin
    age <= now - stamp;
  end

  always_ff @(posedge clk) begin
    over_once  <= (age > timeout);
    over_twice <= ({1'b0, age} > {timeout, 1'b0});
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
      lookup_pending && !busy;
  assign timeout_slot = stage_slot[STAGES-1];
  assign release_valid = stage_valid[STAGES-1] && !stage_dirty[STAGES-1] && over_twice &&
      lookup_quarantined;
  assign release_slot = stage_slot[STAGES-1];

endmodule
