// Read command queue

module ukv_rd_cmdq
  import ukv_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    push,
    input  rd_cmd_t push_cmd,
    output logic    head_valid,
    output rd_cmd_t head_cmd,
    input  logic    pop
);

  localparam int unsigned DEPTH = NUM_CTX;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CMD_W = $bits(rd_cmd_t);

  logic    [PTR_W-1:0] write_ptr;
  logic    [PTR_W-1:0] read_ptr;
  logic    [  PTR_W:0] stored;
  logic                read_en;
  logic                read_pending;
  logic    [CMD_W-1:0] read_data;
  logic    [      1:0] out_count;
  rd_cmd_t             out_entry     [2];
  logic    [      1:0] out_after_pop;
  logic                bypass;

  // Skip the RAM when it is empty and the output buffer has room. Nothing can be
  // older than the command then, so the order is kept.
  assign bypass = push && (stored == '0) && !read_pending && (out_count != 2'd2);

  // Store commands
  ukv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CMD_W)
  ) u_ram (
      .clk  (clk),
      .we   (push && !bypass && rst_n),
      .waddr(write_ptr),
      .wdata(push_cmd),
      .re   (read_en),
      .raddr(read_ptr),
      .rdata(read_data)
  );

  // Prefetch into a two-entry output buffer
  assign out_after_pop = out_count - 2'(pop);
  assign read_en = (stored != '0) && ((out_after_pop + 2'(read_pending)) < 2'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      stored       <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push && !bypass) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_en) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored       <= stored + (PTR_W + 1)'(push && !bypass) - (PTR_W + 1)'(read_en);
      read_pending <= read_en;
    end
  end

  // Shift the output buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count <= '0;
    end else begin
      out_count <= out_after_pop + 2'(read_pending) + 2'(bypass);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      out_entry[0] <= out_entry[1];
    end
    if (read_pending) begin
      if (out_after_pop == 2'd0) begin
        out_entry[0] <= rd_cmd_t'(read_data);
      end else begin
        out_entry[1] <= rd_cmd_t'(read_data);
      end
    end
    if (bypass) begin
      if (out_after_pop == 2'd0) begin
        out_entry[0] <= push_cmd;
      end else begin
        out_entry[1] <= push_cmd;
      end
    end
  end

  assign head_valid = (out_count != 2'd0);
  assign head_cmd   = out_entry[0];

endmodule
