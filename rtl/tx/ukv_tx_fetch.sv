// Reply fields and value lines

module ukv_tx_fetch
  import ukv_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter int unsigned RING_LINES = 64,
    localparam int unsigned RING_W = $clog2(RING_LINES),
    localparam int unsigned DESC_W = $bits(resp_t) - $bits(fill_t) + REPLY_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         port_rst_n,
    input  logic                         resp_valid,
    input  resp_t                        resp_in,
    input  logic                         desc_pop,
    output logic                         desc_valid,
    output logic            [DESC_W-1:0] desc,
    input  logic                         sum_pop,
    output logic                         sum_valid,
    output logic            [      31:0] sum,
    input  logic                         ring_free,
    output logic                         ring_we,
    output logic            [RING_W-1:0] ring_waddr,
    output logic            [DATA_W-1:0] ring_wdata,
           ukv_ctxrd_if.src              reply_rd,
           ukv_bufrd_if.src              value_rd,
           ukv_fill_if.tx                fill
);

  localparam int unsigned RESP_COUNT_W = $clog2(NUM_CTX + 2);
  localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 2);
  localparam int unsigned INFLIGHT = 16;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT + 1);
  localparam int unsigned TAG_PTR_W = $clog2(INFLIGHT);
  localparam int unsigned USED_W = RING_W + 1;
  localparam int unsigned REM_W = 7;
  localparam int unsigned WORDS = DATA_W / 16;
  localparam int unsigned LINE_SUM_W = 22;
  localparam int unsigned FILL_W = $bits(fill_t) - 1;

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [OBJ_LINES_W-1:0] lines;
    logic [VALUE_LEN_W-1:0] value_len;
    logic                   fill;
  } read_t;

  typedef struct packed {
    logic                        first;
    logic                        last;
    logic [REM_W-1:0]            bytes;
    logic                        fill;
    logic [CACHE_LINE_IDX_W-1:0] line;
  } line_tag_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } side_t;

  // Response queue
  logic                               queue_valid;
  resp_t                              queue_head;
  logic                               queue_pop;
  // Occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [RESP_COUNT_W-1:0]       queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [    CREDIT_W-1:0]       credits;

  // Reply read
  logic                               reply_wait;
  resp_t                              reply_resp;
  reply_t                             reply;
  logic                               has_value;
  logic      [ OBJ_LINES_W-1:0]       value_lines;

  // Line reads
  logic                               read_valid;
  logic                               read_request;
  read_t                              read_head;
  read_t                              read_entry;
  // Occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     COUNT_W-1:0]       read_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  LINE_IDX_W-1:0]       read_line;
  logic      [      USED_W-1:0]       ring_used;
  logic      [  INFLIGHT_W-1:0]       inflight;
  logic                               issue;
  logic                               issue_last;
  logic      [       REM_W+2:0]       line_end;
  line_tag_t                          issue_tag;
  line_tag_t [    INFLIGHT-1:0]       tags;
  logic      [   TAG_PTR_W-1:0]       tag_wptr;
  logic      [   TAG_PTR_W-1:0]       tag_rptr;
  line_tag_t                          rsp_tag;

  // Fill requests of the answers whose lines are read
  logic                               fill_push;
  logic                               fill_pop;
  logic                               fill_head_valid;
  logic      [      FILL_W-1:0]       fill_head;
  // Occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     COUNT_W-1:0]       fill_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Line sums
  side_t                              mask_side;
  logic      [       WORDS-1:0][15:0] mask_word;
  side_t                              line_side;
  logic      [  LINE_SUM_W-1:0]       line_sum;
  logic      [            31:0]       acc;
  logic      [            31:0]       acc_next;
  // Occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     COUNT_W-1:0]       sum_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // Occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     COUNT_W-1:0]       desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue one response per context
  ukv_fifo #(
      .DEPTH(NUM_CTX),
      .WIDTH($bits(resp_t))
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (resp_valid),
      .push_data (resp_in),
      .pop       (queue_pop),
      .head_valid(queue_valid),
      .head_data (queue_head),
      .count     (queue_count)
  );

  // Read the reply fields while the descriptor queue has room. Only the request is gated by
  // port_rst_n, to keep the port off the pop. A pop in reset sends no read, and the descriptor it
  // leaves is cleared when the copy of rst_n resets the queues.
  assign queue_pop = queue_valid && (credits != '0);
  assign reply_rd.req_valid = port_rst_n && queue_pop;
  assign reply_rd.req_ctx = queue_head.ctx;
  assign reply = reply_t'(reply_rd.rsp_data[REPLY_W-1:0]);

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      reply_resp <= queue_head;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reply_wait <= 1'b0;
      credits    <= CREDIT_W'(QUEUE_DEPTH);
    end else begin
      reply_wait <= queue_pop;
      credits    <= credits - CREDIT_W'(queue_pop) + CREDIT_W'(desc_pop);
    end
  end

  // Only a GET or MULTI_GET key answered OK carries a value
  assign has_value = ((reply.opcode == OP_GET) || (reply.opcode == OP_MULTI_GET)) &&
      (reply_resp.status == ST_OK) && (reply_resp.value_len != '0);
  assign value_lines = OBJ_LINES_W'((16'(reply_resp.value_len) +
                                     16'(OBJ_VALUE_OFFSET + LINE_BYTES - 1)) >> LINE_SHIFT);

  ukv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .push(reply_wait),
      .push_data({
        reply_resp.ctx, reply_resp.status, reply_resp.value_len, reply_resp.version, reply
      }),
      .pop(desc_pop),
      .head_valid(desc_valid),
      .head_data(desc),
      .count(desc_count)
  );

  assign read_entry = '{
          ctx: reply_resp.ctx,
          lines: value_lines,
          value_len: reply_resp.value_len,
          fill: reply_resp.fill.valid
      };

  ukv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(read_t))
  ) u_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (reply_wait && has_value),
      .push_data (read_entry),
      .pop       (issue && issue_last),
      .head_valid(read_valid),
      .head_data (read_head),
      .count     (read_count)
  );

  // Claim ring lines for the whole value before its first read
  assign read_request = read_valid && (inflight != INFLIGHT_W'(INFLIGHT)) &&
      ((read_line != '0) || (ring_used + USED_W'(read_head.lines) <= USED_W'(RING_LINES)));
  assign value_rd.req_valid = port_rst_n && read_request;
  assign value_rd.req_ctx = read_head.ctx;
  assign value_rd.req_line = read_line;

  // Leave port_rst_n out of the issue for the same reason
  assign issue = read_request && value_rd.req_ready;
  assign issue_last = (4'(read_line) + 4'd1 == read_head.lines);

  // Value bytes of this line end at object offset 40 + value length
  assign line_end = (REM_W + 3)'(OBJ_VALUE_OFFSET) + (REM_W + 3)'(read_head.value_len) -
      {read_line, LINE_SHIFT'(0)};
  assign issue_tag = '{
          first: (read_line == '0),
          last: issue_last,
          bytes: (line_end > (REM_W + 3)'(LINE_BYTES)) ? REM_W'(LINE_BYTES) : REM_W'(line_end),
          fill: read_head.fill,
          line: CACHE_LINE_IDX_W'(read_line)
      };

  always_ff @(posedge clk) begin
    if (issue) begin
      tags[tag_wptr] <= issue_tag;
    end
  end

  assign rsp_tag = tags[tag_rptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_line <= '0;
      ring_used <= '0;
      inflight  <= '0;
      tag_wptr  <= '0;
      tag_rptr  <= '0;
    end else begin
      if (issue) begin
        read_line <= issue_last ? '0 : read_line + 1'b1;
        tag_wptr  <= tag_wptr + 1'b1;
      end
      if (value_rd.rsp_valid) begin
        tag_rptr <= tag_rptr + 1'b1;
      end
      ring_used <= ring_used + ((issue && read_line == '0) ? USED_W'(read_head.lines) : '0) -
          USED_W'(ring_free);
      inflight <= inflight + INFLIGHT_W'(issue) - INFLIGHT_W'(value_rd.rsp_valid);
    end
  end

  // Store each returned line in the ring
  assign ring_we = value_rd.rsp_valid;
  assign ring_wdata = value_rd.rsp_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_waddr <= '0;
    end else if (value_rd.rsp_valid) begin
      ring_waddr <= ring_waddr + 1'b1;
    end
  end

  // Keep the fill request of each answer whose lines are read, until its last line returns.
  // Answers between the reply read and their last line hold descriptor credits, so the queue
  // needs no more places than there are credits.
  assign fill_push = reply_wait && has_value && reply_resp.fill.valid;
  assign fill_pop  = value_rd.rsp_valid && rsp_tag.fill && rsp_tag.last;

  ukv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(FILL_W)
  ) u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fill_push),
      .push_data (reply_resp.fill[FILL_W-1:0]),
      .pop       (fill_pop),
      .head_valid(fill_head_valid),
      .head_data (fill_head),
      .count     (fill_count)
  );

  // Pass the unmasked lines of a fill to the cache as they return
  assign fill.valid = value_rd.rsp_valid && rsp_tag.fill;
  assign fill.first = rsp_tag.first;
  assign fill.last  = rsp_tag.last;
  assign fill.line  = rsp_tag.line;
  assign fill.data  = value_rd.rsp_data;
  assign fill.fill  = {fill_head_valid, fill_head};

  // Mask each line to the value bytes
  always_ff @(posedge clk) begin
    for (int w = 0; w < WORDS; w++) begin
      for (int half = 0; half < 2; half++) begin
        mask_word[w][8*(1-half)+:8] <= ((REM_W'(2 * w + half) < rsp_tag.bytes) &&
            (!rsp_tag.first || (2 * w + half) >= OBJ_VALUE_OFFSET)) ?
            value_rd.rsp_data[8*(2*w+half)+:8] : 8'h00;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_side <= '0;
    end else begin
      mask_side <= '{valid: value_rd.rsp_valid, first: rsp_tag.first, last: rsp_tag.last};
    end
  end

  ukv_sum #(
      .WORDS (WORDS),
      .SIDE_W($bits(side_t))
  ) u_line_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .word    (mask_word),
      .side_in (mask_side),
      .sum     (line_sum),
      .side_out(line_side)
  );

  // Accumulate the lines of a value
  assign acc_next = (line_side.first ? '0 : acc) + 32'(line_sum);

  always_ff @(posedge clk) begin
    if (line_side.valid) begin
      acc <= acc_next;
    end
  end

  ukv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(32)
  ) u_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (line_side.valid && line_side.last),
      .push_data (acc_next),
      .pop       (sum_pop),
      .head_valid(sum_valid),
      .head_data (sum),
      .count     (sum_count)
  );

endmodule
