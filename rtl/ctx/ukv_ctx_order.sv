// Arrival queue of admissions and verdicts

module ukv_ctx_order
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Arrivals of one cycle, the first queued ahead of the second
    input logic             first_valid,
    input logic [CTX_W-1:0] first_ctx,
    input logic             second_valid,
    input logic [CTX_W-1:0] second_ctx,

    // Oldest arrival
    output logic             head_valid,
    output logic [CTX_W-1:0] head_ctx,
    input  logic             pop
);

  // A context waits here at most once, so the queue is a list linked
  // through the contexts
  logic [CTX_W-1:0] next_q[NUM_CTX];
  logic [CTX_W-1:0] tail_q;
  logic [  CTX_W:0] count;
  logic             lead_valid;
  logic [CTX_W-1:0] lead_ctx;
  logic [CTX_W-1:0] last_ctx;
  logic             pair;
  logic             keep;

  // Order the arrivals of this cycle
  assign lead_valid = first_valid || second_valid;
  assign lead_ctx   = first_valid ? first_ctx : second_ctx;
  assign last_ctx   = second_valid ? second_ctx : first_ctx;
  assign pair       = first_valid && second_valid;

  // Whether an older entry stays after the pop
  assign keep       = (count != '0) && !(pop && count == (CTX_W + 1)'(1));

  assign head_valid = count != '0;

  // Link the arrivals behind the tail
  always_ff @(posedge clk) begin
    if (pair) begin
      next_q[first_ctx] <= second_ctx;
    end
    if (lead_valid && keep) begin
      next_q[tail_q] <= lead_ctx;
    end
  end

  // Advance the head, the tail and the count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ctx <= '0;
      tail_q   <= '0;
      count    <= '0;
    end else begin
      if (!keep) begin
        if (lead_valid) begin
          head_ctx <= lead_ctx;
        end
      end else if (pop) begin
        head_ctx <= next_q[head_ctx];
      end
      if (lead_valid) begin
        tail_q <= last_ctx;
      end
      count <= count + (CTX_W + 1)'(lead_valid) + (CTX_W + 1)'(pair) - (CTX_W + 1)'(pop);
    end
  end

endmodule
