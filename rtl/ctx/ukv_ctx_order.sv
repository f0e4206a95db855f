// Arrival queue of admissions and fallbacks

module ukv_ctx_order
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Arrivals of one cycle, the first ahead of the second
    input logic             first_arrive,
    input logic [CTX_W-1:0] first_ctx,
    input logic             second_arrive,
    input logic [CTX_W-1:0] second_ctx,

    // When the pick is taken, it pops the head or passes the earlier
    // arrival past the empty queue
    input logic pop,
    input logic direct,
    input logic ready,

    // Oldest arrival
    output logic             head_valid,
    output logic [CTX_W-1:0] head_ctx
);

  // A context waits here at most once, so the queue is a list linked
  // through the contexts
  logic [CTX_W-1:0] next_q     [NUM_CTX];
  logic [CTX_W-1:0] tail_q;
  logic [CTX_W-1:0] succ_q;
  logic [  CTX_W:0] count;
  logic             arrive;
  logic [CTX_W-1:0] arrive_ctx;
  logic             leave;
  logic [  CTX_W:0] count_stay;
  logic [CTX_W-1:0] head_stay;
  logic [CTX_W-1:0] succ_stay;
  logic [CTX_W-1:0] head_taken;
  logic [CTX_W-1:0] succ_taken;

  assign head_valid = count != '0;
  assign arrive     = first_arrive || second_arrive;
  assign arrive_ctx = first_arrive ? first_ctx : second_ctx;

  // Link every arrival behind the tail, whether or not it is queued, to keep
  // the pick out of the link decode. An arrival is taken past the queue only
  // while the queue is empty, and then the old tail and the arrival's own
  // link are not read before they are written again.
  always_ff @(posedge clk) begin
    if (first_arrive && second_arrive) begin
      next_q[first_ctx] <= second_ctx;
    end
    if (arrive) begin
      next_q[tail_q] <= arrive_ctx;
    end
  end

  // Form the head and its successor both without and with a take, so that
  // the ready, which settles late, only selects between results of the
  // registers and the arrivals. The successor equals next_q[head_ctx] while
  // two or more wait, so a pop never reads the link array behind the ready.
  always_comb begin
    head_stay = head_ctx;
    succ_stay = succ_q;
    if (count == '0) begin
      if (arrive) begin
        head_stay = arrive_ctx;
      end
      succ_stay = second_ctx;
    end else if (count == (CTX_W + 1)'(1)) begin
      succ_stay = arrive_ctx;
    end

    head_taken = head_stay;
    succ_taken = succ_stay;
    if (pop) begin
      if (count == (CTX_W + 1)'(1)) begin
        head_taken = arrive_ctx;
        succ_taken = second_ctx;
      end else begin
        head_taken = succ_q;
        succ_taken = (count == (CTX_W + 1)'(2)) ? arrive_ctx : next_q[succ_q];
      end
    end else if (direct) begin
      // Only the second arrival can stay behind a direct take
      head_taken = second_ctx;
    end
  end

  // Count the arrivals, less the one a take removes
  assign count_stay = count + (CTX_W + 1)'(first_arrive) + (CTX_W + 1)'(second_arrive);
  assign leave = pop || (direct && arrive);

  // Advance the head, its successor, the tail and the count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ctx <= '0;
      succ_q   <= '0;
      tail_q   <= '0;
      count    <= '0;
    end else begin
      head_ctx <= ready ? head_taken : head_stay;
      succ_q   <= ready ? succ_taken : succ_stay;
      if (arrive) begin
        tail_q <= second_arrive ? second_ctx : first_ctx;
      end
      count <= (ready && leave) ? count_stay - (CTX_W + 1)'(1) : count_stay;
    end
  end

endmodule
