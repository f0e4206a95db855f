// Response unit assertions

module ukv_tx_chk
  import ukv_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           unit_rst_n,
    input logic                           mac_tx_tvalid,
    input logic                           mac_tx_tready,
    input logic                           mac_tx_tlast,
    input logic    [            BE_W-1:0] mac_tx_tkeep,
    input logic    [          DATA_W-1:0] mac_tx_tdata,
    input logic                           resp_valid,
    input logic    [           CTX_W-1:0] resp_ctx,
    input status_e                        resp_status,
    input logic    [     VALUE_LEN_W-1:0] resp_value_len,
    input logic                           resp_version_odd,
    input fill_t                          resp_fill,
    input logic                           done_valid,
    input logic    [           CTX_W-1:0] done_ctx,
    input logic                           reply_req,
    input logic                           reply_rsp,
    input logic                           value_req_valid,
    input logic                           value_req_ready,
    input logic    [           CTX_W-1:0] value_req_ctx,
    input logic    [      LINE_IDX_W-1:0] value_req_line,
    input logic                           value_rsp_valid,
    input logic                           fill_valid,
    input logic                           fill_first,
    input logic                           fill_last,
    input logic    [CACHE_LINE_IDX_W-1:0] fill_line,
    input fill_t                          fill_fill,
    input logic                           fill_head_valid,
    input logic    [                 4:0] inflight,
    input logic    [                 6:0] ring_used,
    input logic    [                 7:0] queue_count,
    input logic    [                 4:0] desc_count,
    input logic    [                 4:0] read_count,
    input logic    [                 4:0] sum_count
);

  localparam int unsigned OPCODE_BYTE = FRAME_KV_OFFSET + 2;
  localparam int unsigned STATUS_BYTE = FRAME_KV_OFFSET + 3;
  localparam int unsigned VALUE_LEN_BYTE = FRAME_KV_OFFSET + 8;
  localparam int unsigned INDEX_BYTE = FRAME_KV_OFFSET + 11;
  localparam int unsigned VERSION_BYTE = FRAME_KV_OFFSET + 12;

  logic [NUM_CTX-1:0] pending;
  logic               first_beat;
  logic [        7:0] out_opcode;
  logic [        7:0] out_status;
  logic [       15:0] out_value_len;
  logic [        7:0] out_index;
  logic               out_get;
  logic [       31:0] out_version;

  // Fill expectations per context and the lines in flight
  localparam int unsigned INFLIGHT = 16;

  logic  [         NUM_CTX-1:0] fill_want;
  fill_t                        fill_sent   [ NUM_CTX];
  logic  [       OBJ_LINES_W:0] fill_lines  [ NUM_CTX];
  logic  [           CTX_W-1:0] flight_ctx  [INFLIGHT];
  logic  [      LINE_IDX_W-1:0] flight_line [INFLIGHT];
  logic  [                 3:0] flight_wptr;
  logic  [                 3:0] flight_rptr;
  logic  [           CTX_W-1:0] rsp_ctx;
  logic  [      LINE_IDX_W-1:0] rsp_line;
  logic                         fill_open;
  logic  [CACHE_LINE_IDX_W-1:0] fill_prev;

  // Track one response per context until its release. The models of the unit's state are reset
  // from the unit's copy of rst_n, because the unit also drops what reaches it in the first cycle
  // after reset.
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      pending <= '0;
    end else begin
      if (resp_valid) begin
        pending[resp_ctx] <= 1'b1;
      end
      if (done_valid) begin
        pending[done_ctx] <= 1'b0;
      end
    end
  end

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> !pending[resp_ctx]);
  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> pending[done_ctx]);
  a_value_len :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid && resp_status == ST_OK |->
      resp_value_len <= VALUE_LEN_W'(VALUE_MAX_BYTES));
  a_mismatch_even :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid && resp_status == ST_MISMATCH |->
      !resp_version_odd);

  // Record what each context's answer should pass to the cache
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      fill_want <= '0;
    end else if (resp_valid) begin
      fill_want[resp_ctx] <= resp_fill.valid && (resp_status == ST_OK);
    end
  end

  always_ff @(posedge clk) begin
    if (resp_valid) begin
      fill_sent[resp_ctx] <= resp_fill;
      fill_lines[resp_ctx] <= (OBJ_LINES_W + 1)'((16'(resp_value_len) + 16'(OBJ_VALUE_OFFSET + LINE_BYTES - 1)) >> LINE_SHIFT);
    end
  end

  a_fill_value_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && resp_fill.valid && (resp_status == ST_OK) |->
      (resp_value_len != '0) && (resp_value_len <= VALUE_LEN_W'(CACHE_LINES * LINE_BYTES - OBJ_VALUE_OFFSET)));

  // Follow each line read from its request to its data
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      flight_wptr <= '0;
      flight_rptr <= '0;
    end else begin
      if (value_req_valid && value_req_ready) begin
        flight_wptr <= flight_wptr + 1'b1;
      end
      if (value_rsp_valid) begin
        flight_rptr <= flight_rptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (value_req_valid && value_req_ready) begin
      flight_ctx[flight_wptr]  <= value_req_ctx;
      flight_line[flight_wptr] <= value_req_line;
    end
  end

  assign rsp_ctx  = flight_ctx[flight_rptr];
  assign rsp_line = flight_line[flight_rptr];

  // Track the answer whose fill lines are passing
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      fill_open <= 1'b0;
    end else if (fill_valid) begin
      fill_open <= !fill_last;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      fill_prev <= fill_line;
    end
  end

  // Every line read for an answer with a fill goes to the cache as it returns, and no other
  a_fill_every_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      value_rsp_valid |-> fill_valid == fill_want[rsp_ctx]);
  a_fill_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> value_rsp_valid);

  // Lines of one fill run from 0 to the value's last line, in order and unmixed with others
  a_fill_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> (LINE_IDX_W'(fill_line) == rsp_line) && (rsp_line < LINE_IDX_W'(CACHE_LINES)) &&
      (fill_first == (rsp_line == '0)) &&
      (fill_last == ((OBJ_LINES_W + 1)'(rsp_line) + 1'b1 == fill_lines[rsp_ctx])));
  a_fill_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> (fill_first != fill_open) && (fill_first || (fill_line == fill_prev + 1'b1)));
  a_fill_unmixed :
  assert property (@(posedge clk) disable iff (!rst_n) value_rsp_valid && fill_open |-> fill_valid);

  // The first line carries the answer's own fill request
  a_fill_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && fill_first |-> fill_fill.valid && (fill_fill == fill_sent[rsp_ctx]));
  a_fill_queued :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_head_valid);

  c_fill_four_lines :
  cover property (@(posedge clk) disable iff (!rst_n) fill_valid && fill_last && (fill_line == 2'd3));
  c_fill_gap :
  cover property (@(posedge clk) disable iff (!rst_n) fill_open && !value_rsp_valid);

  // Find the first beat of each frame
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      first_beat <= 1'b1;
    end else if (mac_tx_tvalid && mac_tx_tready) begin
      first_beat <= mac_tx_tlast;
    end
  end

  assign out_opcode = mac_tx_tdata[8*OPCODE_BYTE+:8];
  assign out_status = mac_tx_tdata[8*STATUS_BYTE+:8];
  assign out_value_len = {mac_tx_tdata[8*VALUE_LEN_BYTE+:8], mac_tx_tdata[8*(VALUE_LEN_BYTE+1)+:8]};
  assign out_index = mac_tx_tdata[8*INDEX_BYTE+:8];
  assign out_get = out_opcode inside {OP_GET | OP_RESPONSE, OP_MULTI_GET | OP_RESPONSE};
  assign out_version = {
    mac_tx_tdata[8*VERSION_BYTE+:8],
    mac_tx_tdata[8*(VERSION_BYTE+1)+:8],
    mac_tx_tdata[8*(VERSION_BYTE+2)+:8],
    mac_tx_tdata[8*(VERSION_BYTE+3)+:8]
  };

  // Answer with the request opcode, a value for GET and MULTI_GET OK only, a version for OK and
  // VERSION_MISMATCH only
  a_out_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tx_tvalid && first_beat |->
      out_opcode[7] && (out_status == 8'(ST_UNSUPPORTED) || out_opcode inside {
      OP_GET | OP_RESPONSE, OP_PUT | OP_RESPONSE, OP_DELETE | OP_RESPONSE, OP_MULTI_GET | OP_RESPONSE
  }));
  a_out_value :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tx_tvalid && first_beat &&
      !(out_get && out_status == 8'(ST_OK)) |-> out_value_len == '0);

  // Only a MULTI_GET answer carries a key index, which is below the batch size limit
  a_out_index :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tx_tvalid && first_beat |->
      (out_opcode == (OP_MULTI_GET | OP_RESPONSE) ? out_index < 8'(BATCH_MAX) : out_index == '0));
  a_out_version :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tx_tvalid && first_beat &&
      out_status != 8'(ST_OK) && out_status != 8'(ST_MISMATCH) |-> out_version == '0);
  a_out_mismatch_even :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tx_tvalid && first_beat &&
      out_status == 8'(ST_MISMATCH) |-> !out_version[0]);

  // Valid stays low in reset, and a beat is held until taken
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mac_tx_tvalid);
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tx_tvalid && !mac_tx_tready |=>
      mac_tx_tvalid && $stable(
      mac_tx_tdata
  ) && $stable(
      mac_tx_tkeep
  ) && $stable(
      mac_tx_tlast
  ));

  // Every valid leaving the unit is low in reset and in the first cycle after it
  logic quiet;

  assign quiet = !mac_tx_tvalid && !mac_tx_tlast && !done_valid && !reply_req && !value_req_valid &&
      !fill_valid;

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> quiet);
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> quiet);

  // Keep bytes are contiguous, and only the last beat is partial
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tx_tvalid |-> mac_tx_tkeep[0] &&
      ((mac_tx_tkeep & (mac_tx_tkeep + 1'b1)) == '0));
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) mac_tx_tvalid && !mac_tx_tlast |->
      mac_tx_tkeep == '1);

  // Reply data comes back one cycle after its request
  a_reply_latency :
  assert property (@(posedge clk) disable iff (!rst_n) reply_req |=> reply_rsp);
  a_reply_unrequested :
  assert property (@(posedge clk) disable iff (!rst_n) reply_rsp |-> $past(reply_req));

  // Hold a value read until it is taken, and take only requested lines
  a_value_hold :
  assert property (@(posedge clk) disable iff (!rst_n) value_req_valid && !value_req_ready |=>
      value_req_valid && $stable(
      value_req_ctx
  ) && $stable(
      value_req_line
  ));
  a_value_requested :
  assert property (@(posedge clk) disable iff (!rst_n) value_rsp_valid |-> inflight != '0);

  // Queues and the ring never overfill
  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= 5'd16);
  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= 7'd64);
  a_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 8'd129);
  a_desc :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count <= 5'd17);
  a_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_count <= 5'd17);
  a_sum :
  assert property (@(posedge clk) disable iff (!rst_n) sum_count <= 5'd17);

endmodule

bind ukv_tx ukv_tx_chk u_ukv_tx_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .unit_rst_n      (unit_rst_n),
    .mac_tx_tvalid   (mac_tx_tvalid),
    .mac_tx_tready   (mac_tx_tready),
    .mac_tx_tlast    (mac_tx_tlast),
    .mac_tx_tkeep    (mac_tx_tkeep),
    .mac_tx_tdata    (mac_tx_tdata),
    .resp_valid      (resp.valid),
    .resp_ctx        (resp.resp.ctx),
    .resp_status     (resp.resp.status),
    .resp_value_len  (resp.resp.value_len),
    .resp_version_odd(resp.resp.version[0]),
    .resp_fill       (resp.resp.fill),
    .done_valid      (resp.done_valid),
    .done_ctx        (resp.done_ctx),
    .reply_req       (reply_rd.req_valid),
    .reply_rsp       (reply_rd.rsp_valid),
    .value_req_valid (value_rd.req_valid),
    .value_req_ready (value_rd.req_ready),
    .value_req_ctx   (value_rd.req_ctx),
    .value_req_line  (value_rd.req_line),
    .value_rsp_valid (value_rd.rsp_valid),
    .fill_valid      (fill.valid),
    .fill_first      (fill.first),
    .fill_last       (fill.last),
    .fill_line       (fill.line),
    .fill_fill       (fill.fill),
    .fill_head_valid (u_fetch.fill_head_valid),
    .inflight        (5'(u_fetch.inflight)),
    .ring_used       (7'(u_fetch.ring_used)),
    .queue_count     (8'(u_fetch.queue_count)),
    .desc_count      (5'(u_fetch.desc_count)),
    .read_count      (5'(u_fetch.read_count)),
    .sum_count       (5'(u_fetch.sum_count))
);
