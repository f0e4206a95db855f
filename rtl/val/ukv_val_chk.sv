// Validator checks

module ukv_val_chk
  import ukv_pkg::*;
#(
    parameter int unsigned LATENCY = 6
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rdval_valid,
    input logic       [         CTX_W-1:0] rdval_ctx,
    input rd_kind_e                        rdval_kind,
    input logic                            rdval_is_put,
    input logic                            rdval_locked,
    input logic                            rdval_charge,
    input logic                            rdval_line_valid,
    input logic                            rdval_done,
    input rd_status_e                      rdval_status,
    input logic       [        DATA_W-1:0] rdval_data,
    input logic                            key_req_valid,
    input logic                            key_rsp_valid,
    input cond_t                           key_cond,
    input lock_hold_t [NUM_LOCK_SLOTS-1:0] hold,
    input logic                            cand_we,
    input logic                            verdict_valid,
    input verdict_t                        verdict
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

  // Find the slots that link the object of the context's own lock
  logic  [  NUM_LOCK_SLOTS-1:0] hold_hit;
  logic  [     LINE_ADDR_W-1:0] hold_line;
  slot_t [SLOTS_PER_BUCKET-1:0] rdval_slots;
  logic  [SLOTS_PER_BUCKET-1:0] hold_match;

  assign rdval_slots = rdval_data;

  always_comb begin
    hold_line = '0;
    for (int slot = 0; slot < NUM_LOCK_SLOTS; slot++) begin
      hold_hit[slot] = hold[slot].valid && (hold[slot].ctx == rdval_ctx);
      if (hold_hit[slot]) begin
        hold_line = hold[slot].line_addr;
      end
    end
    for (int slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
      hold_match[slot] = (|hold_hit) && rdval_line_valid &&
          (rdval_slots[slot].line_addr == hold_line);
    end
  end

  // Carry the kind of each done message to its verdict
  rd_kind_e                        verdict_kind [LATENCY];
  logic                            verdict_put  [LATENCY];
  logic                            verdict_lock [LATENCY];
  logic     [SLOTS_PER_BUCKET-1:0] verdict_match[LATENCY];

  always_ff @(posedge clk) begin
    verdict_kind[0]  <= rdval_kind;
    verdict_put[0]   <= rdval_is_put;
    verdict_lock[0]  <= rdval_locked;
    verdict_match[0] <= hold_match;
    for (int stage = 1; stage < LATENCY; stage++) begin
      verdict_kind[stage]  <= verdict_kind[stage-1];
      verdict_put[stage]   <= verdict_put[stage-1];
      verdict_lock[stage]  <= verdict_lock[stage-1];
      verdict_match[stage] <= verdict_match[stage-1];
    end
  end

  logic                        put_line0;
  logic                        open_line0;
  logic                        locked_bucket;
  logic [SLOTS_PER_BUCKET-1:0] match;
  logic [SLOTS_PER_BUCKET-1:0] below_slot;

  assign put_line0 = verdict_put[LATENCY-1] && verdict_kind[LATENCY-1] == RD_LINE0;
  assign open_line0 = put_line0 && !verdict_lock[LATENCY-1];
  assign locked_bucket = verdict_lock[LATENCY-1] && verdict_kind[LATENCY-1] == RD_BUCKET;
  assign match = verdict_match[LATENCY-1];
  assign below_slot = (SLOTS_PER_BUCKET'(1) << verdict.slot) - 1'b1;

  // Keep the condition and first version of each context's latest line
  // The key record answers one cycle after the line, and no message of the context follows
  // before its verdict.
  logic [    CTX_W-1:0] key_ctx;
  logic [VERSION_W-1:0] key_version;
  logic                 line_delete     [NUM_CTX];
  logic                 line_conditional[NUM_CTX];
  logic [VERSION_W-1:0] line_expected   [NUM_CTX];
  logic [VERSION_W-1:0] line_first      [NUM_CTX];

  always_ff @(posedge clk) begin
    key_ctx     <= rdval_ctx;
    key_version <= rdval_data[VERSION_W-1:0];
    if (key_rsp_valid) begin
      line_delete[key_ctx]      <= key_cond.is_delete;
      line_conditional[key_ctx] <= key_cond.conditional;
      line_expected[key_ctx]    <= key_cond.expected;
      line_first[key_ctx]       <= key_version;
    end
  end

  logic                 conditional;
  logic [VERSION_W-1:0] expected;
  logic [VERSION_W-1:0] first;

  assign conditional = line_conditional[verdict.ctx];
  assign expected = line_expected[verdict.ctx];
  assign first = line_first[verdict.ctx];

  // A mismatch comes from a conditional writer's unlocked first line with an even version
  a_mismatch_first_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_MISMATCH |-> open_line0 && conditional &&
      !first[0] && first != expected && verdict.version == first);

  // A DELETE writes no object, so it is never too large
  a_delete_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_TOO_LARGE |-> !line_delete[verdict.ctx]);

  // A conditional CAS compares with s when s equals e, and with e when s is odd
  a_cond_cas_version :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_OBJECT_OK && open_line0 && conditional |->
      (first[0] ? verdict.version == expected : verdict.version == first && first == expected));

  // A locked bucket read comes whole and never reaches the candidate RAM
  a_locked_bucket_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_line_valid && rdval_kind == RD_BUCKET && rdval_locked |-> rdval_done);
  a_locked_bucket_no_cand :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_kind == RD_BUCKET && rdval_locked |-> !cand_we);
  a_hold_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_kind == RD_BUCKET && rdval_locked |-> $onehot0(
      hold_hit
  ));

  // The locked bucket verdict names the lowest slot that links the held object
  a_delete_slot_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_CHECK_OK && verdict_kind[LATENCY-1] == RD_BUCKET |->
      verdict_lock[LATENCY-1] && match[verdict.slot] && (match & below_slot) == '0);
  a_delete_slot_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_CHECK_FAIL && verdict_kind[LATENCY-1] == RD_BUCKET |->
      verdict_lock[LATENCY-1] && match == '0);
  a_locked_bucket_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && locked_bucket |-> verdict.verdict inside {VD_CHECK_OK, VD_CHECK_FAIL, VD_ERROR});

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

  // Conditional outcomes at the first line
  c_mismatch_line0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_MISMATCH);
  c_cas_expected :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.verdict == VD_OBJECT_OK && open_line0 && conditional && first[0]);

  // DELETE's bucket read under the lock, with and without its slot
  c_delete_slot_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && locked_bucket && verdict.verdict == VD_CHECK_OK);
  c_delete_slot_missing :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && locked_bucket && verdict.verdict == VD_CHECK_FAIL);

  // Charged bucket read
  c_charge :
  cover property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_done && rdval_kind == RD_BUCKET && rdval_charge);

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
    .rdval_locked    (rdval.msg.meta.locked),
    .rdval_charge    (rdval.msg.meta.charge),
    .rdval_line_valid(rdval.msg.line_valid),
    .rdval_done      (rdval.msg.done),
    .rdval_status    (rdval.msg.status),
    .rdval_data      (rdval.msg.data),
    .key_req_valid   (key_rd.req_valid),
    .key_rsp_valid   (key_rd.rsp_valid),
    .key_cond        (p3_cond),
    .hold            (lockrec.hold),
    .cand_we         (cand_we),
    .verdict_valid   (verdict.valid),
    .verdict         (verdict.verdict)
);
