// Quarantine bound per table

module ukv_rd_bound
  import ukv_pkg::*;
#(
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [QUARANTINE_W-1:0] limit,

    // Slots entering quarantine
    input logic               malformed_valid,
    input logic [TABLE_W-1:0] malformed_table,
    input logic               timeout_valid,
    input logic [TABLE_W-1:0] timeout_table,

    // Slots leaving quarantine
    input logic               release_valid,
    input logic [TABLE_W-1:0] release_table,

    // Tables whose quarantined slots are at the limit
    output logic [TABLES-1:0] at_bound
);

  localparam int unsigned COUNT_W = READ_SLOT_W + 1;

  logic [TABLES-1:0]              malformed_hit;
  logic [TABLES-1:0]              timeout_hit;
  logic [TABLES-1:0]              release_hit;
  logic [TABLES-1:0][COUNT_W-1:0] count;
  logic [TABLES-1:0][COUNT_W-1:0] count_next;
  logic [TABLES-1:0]              bound_next;

  // Decode the table of each event
  if (TABLES > 1) begin : g_tables
    always_comb begin
      for (int index = 0; index < TABLES; index++) begin
        malformed_hit[index] = malformed_valid && (malformed_table == TABLE_W'(index));
        timeout_hit[index]   = timeout_valid && (timeout_table == TABLE_W'(index));
        release_hit[index]   = release_valid && (release_table == TABLE_W'(index));
      end
    end
  end else begin : g_one_table
    // Every slot belongs to table 0 in this build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_tables;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_tables = ^{malformed_table, timeout_table, release_table};

    assign malformed_hit = malformed_valid;
    assign timeout_hit   = timeout_valid;
    assign release_hit   = release_valid;
  end

  // Count quarantined slots. Every possible next count and its compare with the limit are
  // formed from the registers alone, and the events only select one, because the events come
  // late from the sweep's tag lookup. A timeout and a release are never in the same cycle, so a
  // table gains at most two slots or loses one.
  always_comb begin
    for (int index = 0; index < TABLES; index++) begin
      logic [COUNT_W-1:0] up_one;
      logic [COUNT_W-1:0] up_two;
      logic [COUNT_W-1:0] down_one;
      logic [2:0] events;

      up_one   = count[index] + COUNT_W'(1);
      up_two   = count[index] + COUNT_W'(2);
      down_one = count[index] - COUNT_W'(1);
      events   = {malformed_hit[index], timeout_hit[index], release_hit[index]};
      case (events)
        3'b110: count_next[index] = up_two;
        3'b100, 3'b010: count_next[index] = up_one;
        3'b001: count_next[index] = down_one;
        default: count_next[index] = count[index];
      endcase
      case (events)
        3'b110: bound_next[index] = (up_two >= COUNT_W'(limit));
        3'b100, 3'b010: bound_next[index] = (up_one >= COUNT_W'(limit));
        3'b001: bound_next[index] = (down_one >= COUNT_W'(limit));
        default: bound_next[index] = (count[index] >= COUNT_W'(limit));
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count    <= '0;
      at_bound <= '0;
    end else begin
      count    <= count_next;
      at_bound <= bound_next;
    end
  end

endmodule
