// FIFO over the register-file wrapper

module ukv_fifo #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 2)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head_data,
    output logic [COUNT_W-1:0] count
);

  // Split shallow wide arrays, which have no macro shape
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned COLUMNS = (BITS > 4096 && DEPTH < 32) ? (BITS + 4095) / 4096 : 1;
  localparam int unsigned COLUMN_W = (WIDTH + COLUMNS - 1) / COLUMNS;
  localparam int unsigned PAD_W = COLUMNS * COLUMN_W;

  logic [  PTR_W-1:0] wr_ptr;
  logic [  PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] ram_count;
  logic [COUNT_W-1:0] ram_count_up;
  logic [COUNT_W-1:0] ram_count_down;
  logic               fetch;
  logic               fetched;
  logic [  PAD_W-1:0] wdata_pad;
  logic [  PAD_W-1:0] rdata_pad;
  logic [  WIDTH-1:0] head_hold;

  // Fetch the next entry when the head is free or leaving
  assign fetch = (ram_count != '0) && (!head_valid || pop);
  assign wdata_pad = PAD_W'(push_data);

  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    ukv_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(COLUMN_W)
    ) u_ram (
        .clk  (clk),
        .we   (push),
        .waddr(wr_ptr),
        .wdata(wdata_pad[column*COLUMN_W+:COLUMN_W]),
        .re   (fetch),
        .raddr(rd_ptr),
        .rdata(rdata_pad[column*COLUMN_W+:COLUMN_W])
    );
  end

  // Keep the head in a register because the macro output is not held
  always_ff @(posedge clk) begin
    if (fetched) begin
      head_hold <= rdata_pad[WIDTH-1:0];
    end
  end

  assign head_data = fetched ? rdata_pad[WIDTH-1:0] : head_hold;

  // Advance pointers and counts. The count keeps its neighbours one up and one down in
  // registers, so a late pop only selects among registers and no adder follows it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr         <= '0;
      rd_ptr         <= '0;
      ram_count      <= '0;
      ram_count_up   <= COUNT_W'(1);
      ram_count_down <= '1;
      head_valid     <= 1'b0;
      fetched        <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fetch) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (push && !fetch) begin
        ram_count      <= ram_count_up;
        ram_count_up   <= ram_count_up + 1'b1;
        ram_count_down <= ram_count;
      end else if (fetch && !push) begin
        ram_count      <= ram_count_down;
        ram_count_up   <= ram_count;
        ram_count_down <= ram_count_down - 1'b1;
      end
      head_valid <= fetch || (head_valid && !pop);
      fetched    <= fetch;
    end
  end

  assign count = ram_count + COUNT_W'(head_valid);

  // Padding bits of the last column are never read
  if (PAD_W > WIDTH) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rdata_pad[PAD_W-1:WIDTH];
  end

endmodule
