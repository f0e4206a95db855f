// Cache copy queue, re-check and line reads

module ukv_cache_copy
  import ukv_pkg::*;
  import ukv_cache_pkg::*;
#(
    parameter  int unsigned ENTRIES      = CACHE_ENTRIES,
    parameter  int unsigned QUEUE_DEPTH  = NUM_CTX,
    parameter  int unsigned LINE_CREDITS = 4,
    localparam int unsigned IDX_W        = $clog2(ENTRIES),
    localparam int unsigned KEEP_W       = HASH_W - IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Copy requests, one per context at most
    input logic      cmd_valid,
    input copy_cmd_t cmd,

    // Settings and the free-running stamp
    input logic [   STAMP_W-1:0] stamp,
    input logic [          31:0] lifetime,
    input logic [NUM_TABLES-1:0] cache_enable,

    // Register-file read of the entry fields
    output logic                    meta_re,
    output logic        [IDX_W-1:0] meta_raddr,
    input  entry_meta_t             meta_rdata,

    // Tag compare, pin and commits seen by the entries
    output logic [  IDX_W-1:0] check_idx,
    output logic [TABLE_W-1:0] check_table,
    output logic [ KEEP_W-1:0] check_tag,
    input  logic               check_match,
    output logic               pin_req,
    output logic [  IDX_W-1:0] pin_idx,
    input  logic               pin_ok,
    output logic               unpin,
    output logic [  IDX_W-1:0] unpin_idx,
    input  logic               commit,
    input  logic [  IDX_W-1:0] commit_idx,

    // Data RAM reads and the lines they return
    output logic                   read_valid,
    output logic       [IDX_W-1:0] read_idx,
    output copy_read_t             read_tag,
    input  logic                   line_done,

    // Failed re-check
    output logic             fail_valid,
    output logic [CTX_W-1:0] fail_ctx,
    input  logic             fail_ready
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 2);
  localparam int unsigned CREDIT_W = $clog2(LINE_CREDITS + 1);

  logic                               queue_valid;
  copy_cmd_t                          queue_head;
  logic        [   QUEUE_COUNT_W-1:0] queue_count;
  logic                               pop;
  logic        [           IDX_W-1:0] head_idx;

  // Tag and age stage
  logic                               b_valid;
  copy_cmd_t                          b_cmd;
  logic                               b_disturbed;
  logic        [           IDX_W-1:0] b_idx;
  logic        [         STAMP_W-1:0] b_age;

  // Decision stage
  logic                               c_valid;
  copy_cmd_t                          c_cmd;
  entry_meta_t                        c_meta;
  logic                               c_match;
  logic        [         STAMP_W-1:0] c_age;
  logic                               c_aged;
  logic                               c_young;
  logic                               c_enabled;
  logic                               c_disturbed;
  logic        [           IDX_W-1:0] c_idx;
  logic                               c_good;
  logic                               c_pass;
  logic                               c_fail;
  logic                               c_leave;

  // Read stage
  logic                               r_valid;
  logic        [           CTX_W-1:0] r_ctx;
  logic        [           IDX_W-1:0] r_idx;
  entry_meta_t                        r_meta;
  logic        [CACHE_LINE_IDX_W-1:0] r_line;
  logic        [CACHE_LINE_IDX_W-1:0] r_last_line;
  logic                               r_finish;
  logic                               r_free;
  logic        [        CREDIT_W-1:0] inflight;

  // Queue the requests
  ukv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(copy_cmd_t))
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (cmd_valid),
      .push_data (cmd),
      .pop       (pop),
      .head_valid(queue_valid),
      .head_data (queue_head),
      .count     (queue_count)
  );

  // Take the head once the decision stage is free when it arrives there
  assign head_idx = queue_head.hash[IDX_W-1:0];
  assign pop = queue_valid && !b_valid && (!c_valid || c_leave);
  assign meta_re = pop;
  assign meta_raddr = head_idx;

  // A commit to the entry after its fields were read makes the tag compare and fields
  // disagree, so the copy fails its re-check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      b_cmd       <= queue_head;
      b_disturbed <= commit && (commit_idx == head_idx);
    end
  end

  // Compare the tag and take the entry's age
  assign b_idx = b_cmd.hash[IDX_W-1:0];
  assign check_idx = b_idx;
  assign check_table = b_cmd.table_id;
  assign check_tag = b_cmd.hash[HASH_W-1:IDX_W];
  assign b_age = stamp - meta_rdata.stamp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid || (c_valid && !c_leave);
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      c_cmd       <= b_cmd;
      c_meta      <= meta_rdata;
      c_match     <= check_match;
      c_age       <= b_age;
      c_disturbed <= b_disturbed || (commit && (commit_idx == b_idx));
    end else if (c_valid && commit && (commit_idx == c_idx)) begin
      c_disturbed <= 1'b1;
    end
  end

  // Compare the age with the lifetime and look up the cache bit in the first decision
  // cycle, and decide from the next one, so that the register-file output meets one
  // subtract and no compare. A cache bit cleared later also flushes, which the entry's
  // valid bit shows at the decision.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_aged <= 1'b0;
    end else begin
      c_aged <= c_valid && !c_leave;
    end
  end

  always_ff @(posedge clk) begin
    c_young   <= c_age < lifetime;
    c_enabled <= cache_enable[c_cmd.table_id];
  end

  // Pin as the read stage frees, or report the failed re-check
  assign c_idx = c_cmd.hash[IDX_W-1:0];
  assign c_good = c_aged && c_match && c_young && c_enabled && !c_disturbed;
  assign r_free = !r_valid || r_finish;
  assign pin_req = c_valid && c_good && r_free;
  assign pin_idx = c_idx;
  assign c_pass = pin_req && pin_ok;
  assign c_fail = c_aged && !(c_good && pin_ok) && fail_ready;
  assign c_leave = c_pass || c_fail;
  assign fail_valid = c_fail;
  assign fail_ctx = c_cmd.ctx;

  // Read the copied lines, one a cycle while line credits last
  assign read_valid = r_valid && (inflight != CREDIT_W'(LINE_CREDITS));
  assign read_idx = r_idx;
  assign read_tag = '{
          ctx: r_ctx,
          line: r_line,
          first: r_line == '0,
          last: r_line == r_last_line,
          meta: r_meta
      };
  assign r_finish = read_valid && (r_line == r_last_line);
  assign unpin = r_finish;
  assign unpin_idx = r_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid  <= 1'b0;
      r_line   <= '0;
      inflight <= '0;
    end else begin
      r_valid  <= c_pass || (r_valid && !r_finish);
      inflight <= inflight + CREDIT_W'(read_valid) - CREDIT_W'(line_done);
      if (c_pass) begin
        r_line <= '0;
      end else if (read_valid) begin
        r_line <= r_line + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (c_pass) begin
      r_ctx       <= c_cmd.ctx;
      r_idx       <= c_idx;
      r_meta      <= c_meta;
      r_last_line <= CACHE_LINE_IDX_W'(c_meta.copy_lines - 1'b1);
    end
  end

  // The queue count is for the checker
  logic unused_count;
  assign unused_count = ^queue_count;

endmodule
