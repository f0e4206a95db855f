// Statistics counters

module ukv_csr_stats
  import ukv_pkg::*;
#(
    parameter  int unsigned SOURCES = 7,
    localparam int unsigned INDEX_W = $clog2(NUM_STATS)
) (
    input logic clk,
    input logic rst_n,

    // Increment pulses, one vector per unit
    input logic [SOURCES-1:0][NUM_STATS-1:0] stat_inc,

    // Read port, data two cycles after rd_en
    input  logic               rd_en,
    input  logic [INDEX_W-1:0] rd_index,
    input  logic               rd_high,
    output logic [       31:0] rd_data
);

  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = STAT_W - LOW_W;
  localparam int unsigned AMOUNT_W = $clog2(SOURCES + 1);
  localparam int unsigned SNAP_W = STAT_W - 32;

  function automatic logic [AMOUNT_W-1:0] pulse_count(input logic [SOURCES-1:0] pulses);
    logic [AMOUNT_W-1:0] total;
    total = '0;
    for (int s = 0; s < SOURCES; s++) begin
      total = total + AMOUNT_W'(pulses[s]);
    end
    return total;
  endfunction

  logic [NUM_STATS-1:0][SOURCES-1:0] pulse_q;
  logic [NUM_STATS-1:0][  LOW_W-1:0] low_q;
  logic [NUM_STATS-1:0]              carry_q;
  logic [NUM_STATS-1:0][ HIGH_W-1:0] high_q;
  logic [NUM_STATS-1:0][ SNAP_W-1:0] snapshot_q;

  // Register the pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_q <= '0;
    end else begin
      for (int i = 0; i < NUM_STATS; i++) begin
        for (int s = 0; s < SOURCES; s++) begin
          pulse_q[i][s] <= stat_inc[s][i];
        end
      end
    end
  end

  // Count in two stages
  // The low part adds the pulses and registers its carry, which the high part adds one cycle
  // later. The counter value at any cycle is {high + carry, low}.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q   <= '0;
      carry_q <= '0;
      high_q  <= '0;
    end else begin
      for (int i = 0; i < NUM_STATS; i++) begin
        {carry_q[i], low_q[i]} <= {1'b0, low_q[i]} + (LOW_W + 1)'(pulse_count(pulse_q[i]));
        high_q[i] <= high_q[i] + HIGH_W'(carry_q[i]);
      end
    end
  end

  // Select the counter
  logic               sel_valid_q;
  logic               sel_high_q;
  logic [INDEX_W-1:0] sel_index_q;
  logic [  LOW_W-1:0] sel_low_q;
  logic               sel_carry_q;
  logic [ HIGH_W-1:0] sel_upper_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= rd_en;
    end
  end

  // Pad the counters to a power of two so that every index reads a defined value
  localparam int unsigned SLOTS = 1 << INDEX_W;

  logic [SLOTS-1:0][ LOW_W-1:0] low_view;
  logic [SLOTS-1:0]             carry_view;
  logic [SLOTS-1:0][HIGH_W-1:0] high_view;
  logic [SLOTS-1:0][SNAP_W-1:0] snapshot_view;

  assign low_view = $bits(low_view)'(low_q);
  assign carry_view = $bits(carry_view)'(carry_q);
  assign high_view = $bits(high_view)'(high_q);
  assign snapshot_view = $bits(snapshot_view)'(snapshot_q);

  always_ff @(posedge clk) begin
    if (rd_en) begin
      sel_high_q  <= rd_high;
      sel_index_q <= rd_index;
      sel_low_q   <= low_view[rd_index];
      sel_carry_q <= carry_view[rd_index];
      sel_upper_q <= high_view[rd_index];
    end
  end

  // Resolve the pending carry
  logic [HIGH_W-1:0] sel_sum;

  assign sel_sum = sel_upper_q + HIGH_W'(sel_carry_q);
  assign rd_data = sel_high_q ? 32'(snapshot_view[sel_index_q]) : {sel_sum[31-LOW_W:0], sel_low_q};

  // Keep bits 47:32 for the HI read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (sel_valid_q && !sel_high_q && (sel_index_q < INDEX_W'(NUM_STATS))) begin
      snapshot_q[sel_index_q] <= sel_sum[HIGH_W-1-:SNAP_W];
    end
  end

endmodule
