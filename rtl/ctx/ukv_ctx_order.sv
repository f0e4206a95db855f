// Arrival queue of admissions and fallbacks

module ukv_ctx_order
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Arrivals of one cycle, the first ahead of the second, and whether each
    // is queued or was taken past the queue
    input logic             first_arrive,
    input logic             first_push,
    input logic [CTX_W-1:0] first_ctx,
    input logic             second_arrive,
    input logic             second_push,
    input logic [CTX_W-1:0] second_ctx,

    // Oldest arrival
    output logic             head_valid,
    output logic [CTX_W-1:0] head_ctx,
    input  logic             pop
);

  // A context waits here at most once, so the queue is a list linked
  // through the contexts
  logic [CTX_W-1:0] next_q   [NUM_CTX];
  logic [CTX_W-1:0] tail_q;
  logic [  CTX_W:0] count;
  logic             keep;
  logic [CTX_W-1:0] lead_ctx;

  assign head_valid = count != '0;

  // Whether an older entry stays after the pop
  assign keep = (count != '0) && !(pop && count == (CTX_W + 1)'(1));

  // Link every arrival behind the tail, whether or not it is queued, to keep
  // the pick out of the link decode. An arrival is taken past the queue only
  // while the queue is empty, and then the old tail and the arrival's own
  // link are not read before they are written again.
  always_ff @(posedge clk) begin
    if (first_arrive && second_arrive) begin
      next_q[first_ctx] <= second_ctx;
    end
    if (first_arrive || second_arrive) begin
      next_q[tail_q] <= first_arrive ? first_ctx : second_ctx;
    end
  end

  assign lead_ctx = first_push ? first_ctx : second_ctx;

  // Advance the head, the tail and the count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ctx <= '0;
      tail_q   <= '0;
      count    <= '0;
    end else begin
      if (!keep) begin
        if (first_push || second_push) begin
          head_ctx <= lead_ctx;
        end
      end else if (pop) begin
        head_ctx <= next_q[head_ctx];
      end
      if (first_arrive || second_arrive) begin
        tail_q <= second_arrive ? second_ctx : first_ctx;
      end
      count <= count + (CTX_W + 1)'(first_push) + (CTX_W + 1)'(second_push) - (CTX_W + 1)'(pop);
    end
  end

endmodule
