// Cache region writes and validator messages

module ukv_cache_out
  import ukv_pkg::*;
  import ukv_cache_pkg::*;
#(
    parameter int unsigned LINE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Data RAM reads of the copy stage and the two banks' read data
    input  logic                    read_valid,
    input  logic                    read_bank,
    input  copy_read_t              read_tag,
    input  logic       [DATA_W-1:0] bank_rdata[2],
    output logic                    line_done,

    // Failed re-check
    input  logic             fail_valid,
    input  logic [CTX_W-1:0] fail_ctx,
    output logic             fail_ready,

    // Region writes
    output logic                  region_valid,
    input  logic                  region_ready,
    output logic [     CTX_W-1:0] region_ctx,
    output logic [LINE_IDX_W-1:0] region_line,
    output logic [    DATA_W-1:0] region_data,

    // Validator messages
    output logic      val_valid,
    input  logic      val_ready,
    output copy_val_t val_msg
);

  localparam int unsigned LINE_W = $bits(copy_read_t) + DATA_W;
  localparam int unsigned COUNT_W = $clog2(LINE_DEPTH + 2);

  typedef struct packed {
    copy_read_t        tag;
    logic [DATA_W-1:0] data;
  } line_t;

  logic                     ret_valid;
  logic                     ret_bank;
  copy_read_t               ret_tag;
  line_t                    ret_line;
  logic                     head_valid;
  line_t                    head;
  logic       [COUNT_W-1:0] line_count;
  logic                     take;

  // Message being built from line 0 until its last line is written
  logic                     build_valid;
  logic                     build_done;
  copy_val_t                build_msg;
  logic                     fail_held;
  logic       [  CTX_W-1:0] fail_held_ctx;
  logic                     prefer_fail;
  logic                     out_free;
  logic                     load_build;
  logic                     load_fail;
  logic                     build_leaving;

  // Catch the read data a cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
    end else begin
      ret_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      ret_bank <= read_bank;
      ret_tag  <= read_tag;
    end
  end

  assign ret_line = '{tag: ret_tag, data: ret_bank ? bank_rdata[1] : bank_rdata[0]};

  // Queue lines for the region port; the copy stage keeps within LINE_DEPTH lines
  ukv_fifo #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(LINE_W)
  ) u_lines (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ret_valid),
      .push_data (ret_line),
      .pop       (take),
      .head_valid(head_valid),
      .head_data (head),
      .count     (line_count)
  );

  // Hold line 0 of the next copy until the message of the last one moves on. The move is
  // judged from registers alone, so the validator's ready never reaches the region port.
  assign build_leaving = build_valid && build_done && !val_valid && !(fail_held && prefer_fail);
  assign region_valid = head_valid && !(head.tag.first && build_valid && !build_leaving);
  assign region_ctx = head.tag.ctx;
  assign region_line = LINE_IDX_W'(head.tag.line);
  assign region_data = head.data;
  assign take = region_valid && region_ready;
  assign line_done = take;

  // Build the message of a copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_valid <= 1'b0;
      build_done  <= 1'b0;
    end else if (take && head.tag.first) begin
      build_valid <= 1'b1;
      build_done  <= head.tag.last;
    end else if (take && head.tag.last) begin
      build_done <= 1'b1;
    end else if (load_build) begin
      build_valid <= 1'b0;
      build_done  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && head.tag.first) begin
      build_msg <= '{
          ctx: head.tag.ctx,
          copied: 1'b1,
          line_addr: head.tag.meta.line_addr,
          slot_lines: head.tag.meta.slot_lines,
          copy_lines: head.tag.meta.copy_lines,
          stamp: head.tag.meta.stamp,
          data: head.data
      };
    end
  end

  // Hold a failed re-check
  assign fail_ready = !fail_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_held <= 1'b0;
    end else if (fail_valid) begin
      fail_held <= 1'b1;
    end else if (load_fail) begin
      fail_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fail_valid) begin
      fail_held_ctx <= fail_ctx;
    end
  end

  // Alternate between the two message sources
  assign out_free   = !val_valid || val_ready;
  assign load_build = out_free && build_valid && build_done && !(fail_held && prefer_fail);
  assign load_fail  = out_free && fail_held && !load_build;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      val_valid   <= 1'b0;
      prefer_fail <= 1'b0;
    end else begin
      val_valid <= load_build || load_fail || (val_valid && !val_ready);
      if (load_build) begin
        prefer_fail <= 1'b1;
      end else if (load_fail) begin
        prefer_fail <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_build) begin
      val_msg <= build_msg;
    end else if (load_fail) begin
      val_msg <= '{ctx: fail_held_ctx, copied: 1'b0, default: '0};
    end
  end

  // The line count is for the checker
  logic unused_count;
  assign unused_count = ^line_count;

endmodule
