// Validator checks

module ukv_val_chk
  import ukv_pkg::*;
#(
    parameter int unsigned LATENCY = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rdval_valid,
    input logic       [CTX_W-1:0] rdval_ctx,
    input rd_kind_e               rdval_kind,
    input logic                   rdval_is_put,
    input logic                   rdval_line_valid,
    input logic                   rdval_done,
    input rd_status_e             rdval_status,
    input logic                   key_req_valid,
    input logic                   key_rsp_valid,
    input logic                   verdict_valid,
    input verdict_t               verdict
);

  // Track commands whose line has arrived
  logic [NUM_CTX-1:0] line_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_open <= '0;
    end else if (rdval_valid) begin
      line_open[rdval_ctx] <= rdval_line_valid && !rdval_done;
    end
  end

  // At most one line message per command
  a_one_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_line_valid |-> !line_open[rdval_ctx]);

  // Every done gets exactly one verdict after a fixed latency
  a_done_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_done |-> ##LATENCY verdict_valid &&
      (verdict.ctx == $past(
      rdval_ctx, LATENCY
  )));

  a_verdict_done :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> $past(
      rdval_valid && rdval_done, LATENCY
  ));

  // A failed read ends in VD_ERROR and passes on nothing of its data
  a_failed_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_done && (rdval_status != RS_OK) |-> ##LATENCY
      verdict.verdict == VD_ERROR && verdict.line_addr == '0 && verdict.lines == '0 &&
      verdict.version == '0 && verdict.value_len == '0);

  a_verdict_known :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> !$isunknown(verdict));

  // The key read answers in the next cycle
  a_key_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) key_req_valid |=> key_rsp_valid);

  // Count cycles since reset so that history before it is ignored
  localparam int unsigned COUNT_W = $clog2(LATENCY + 2);

  logic [COUNT_W-1:0] since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset <= COUNT_W'(LATENCY)) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // Carry the kind of each done message to its verdict
  rd_kind_e verdict_kind[LATENCY];
  logic     verdict_put [LATENCY];

  always_ff @(posedge clk) begin
    verdict_kind[0] <= rdval_kind;
    verdict_put[0]  <= rdval_is_put;
    for (int stage = 1; stage < LATENCY; stage++) begin
      verdict_kind[stage] <= verdict_kind[stage-1];
      verdict_put[stage]  <= verdict_put[stage-1];
    end
  end

  logic put_line0;

  assign put_line0 = verdict_put[LATENCY-1] && verdict_kind[LATENCY-1] == RD_LINE0;

  // Keep BUSY to a PUT's first-line read and the locked path to GETs
  a_busy_put_line0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_BUSY |-> put_line0);
  a_no_put_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_FALLBACK |-> !verdict_put[LATENCY-1]);

  // Failed reads of each kind
  c_error_bucket :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_ERROR && verdict_kind[LATENCY-1] == RD_BUCKET);
  c_error_object :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_ERROR && verdict_kind[LATENCY-1] == RD_OBJECT);
  c_error_version :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_ERROR && verdict_kind[LATENCY-1] == RD_VERSION);
  c_error_line0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_ERROR && verdict_kind[LATENCY-1] == RD_LINE0);

  // PUT that finds its object not live before the lock, and one out of attempts
  c_put_not_live :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_RETRY && put_line0);
  c_put_busy :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_valid && verdict.verdict == VD_BUSY);

  // Per-context state is written late, so a context sends nothing until its verdict is out
  for (genvar gap = 1; gap <= LATENCY; gap++) begin : g_gap
    a_quiet_after_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        rdval_valid && (since_reset >= COUNT_W'(gap)) && $past(
        rdval_valid && rdval_done, gap
    ) |-> rdval_ctx != $past(
        rdval_ctx, gap
    ));
  end

endmodule

bind ukv_val ukv_val_chk u_val_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rdval_valid     (rdval.valid),
    .rdval_ctx       (rdval.msg.ctx),
    .rdval_kind      (rdval.msg.kind),
    .rdval_is_put    (rdval.msg.meta.is_put),
    .rdval_line_valid(rdval.msg.line_valid),
    .rdval_done      (rdval.msg.done),
    .rdval_status    (rdval.msg.status),
    .key_req_valid   (key_rd.req_valid),
    .key_rsp_valid   (key_rd.rsp_valid),
    .verdict_valid   (verdict.valid),
    .verdict         (verdict.verdict)
);
