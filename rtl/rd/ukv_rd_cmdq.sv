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
  logic                push_ram;
  logic                clear;
  logic    [  PTR_W:0] stored_kept;
  logic    [  PTR_W:0] stored_read;
  logic    [PTR_W-1:0] read_ptr_next;
  logic    [      2:0] held;
  logic                room_kept;
  logic                room_popped;

  // Skip the RAM when it is empty and the output buffer has room. Nothing can be
  // older than the command then, so the order is kept.
  assign bypass = push && (stored == '0) && !read_pending && (out_count != 2'd2);
  assign push_ram = push && !bypass;

  // Keep a command that arrives in the first cycle after reset, while the unit's registered
  // reset is still low. The queue is empty then.
  assign clear = !rst_n && !push;

  // Store commands
  ukv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CMD_W)
  ) u_ram (
      .clk  (clk),
      .we   (push_ram),
      .waddr(write_ptr),
      .wdata(push_cmd),
      .re   (read_en),
      .raddr(read_ptr),
      .rdata(read_data)
  );

  // Prefetch into a two-entry output buffer. The pop comes late from the issue stage, so the
  // read decision and the next counts are formed for both outcomes and the pop only selects.
  assign held = 3'(out_count) + 3'(read_pending);
  assign room_kept = (held < 3'd2);
  assign room_popped = (held < 3'd3);
  assign read_en = (stored != '0) && (pop ? room_popped : room_kept);
  assign out_after_pop = out_count - 2'(pop);
  assign stored_kept = stored + (PTR_W + 1)'(push_ram);
  assign stored_read = stored_kept - 1'b1;
  assign read_ptr_next = read_ptr + 1'b1;

  always_ff @(posedge clk) begin
    if (clear) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      stored       <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push_ram) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_en) begin
        read_ptr <= read_ptr_next;
      end
      stored       <= read_en ? stored_read : stored_kept;
      read_pending <= read_en;
    end
  end

  // Shift the output buffer
  always_ff @(posedge clk) begin
    if (clear) begin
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
