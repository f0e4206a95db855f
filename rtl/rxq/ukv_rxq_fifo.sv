// Register FIFO

module ukv_rxq_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,

    output logic [WIDTH-1:0] head,
    output logic             not_empty,
    output logic             full
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("ukv_rxq_fifo: DEPTH must be a power of two of at least 2");
  end

  logic [WIDTH-1:0] slots[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic do_push;
  logic do_pop;

  // A push into a full FIFO is refused, the checker flags it
  assign do_push = push && (count_q != COUNT_W'(DEPTH));
  assign do_pop  = pop && (count_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(do_push) - COUNT_W'(do_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) begin
      slots[write_ptr_q] <= push_data;
    end
  end

  assign head = slots[read_ptr_q];
  assign not_empty = count_q != '0;
  assign full = count_q == COUNT_W'(DEPTH);

endmodule
