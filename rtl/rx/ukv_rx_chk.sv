// Receive unit assertions

module ukv_rx_chk
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     mac_rx_tvalid,
    input logic                     mac_rx_tready,
    input logic                     free_valid,
    input logic                     claim,
    input logic   [      CTX_W-1:0] free_ctx,
    input logic                     admit_valid,
    input logic   [      CTX_W-1:0] admit_ctx,
    // The checker looks at a few admission fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input admit_t                   admit_fields,
    /* verilator lint_on UNUSEDSIGNAL */
    input cond_t                    admit_cond,
    input logic   [            7:0] admit_opcode,
    // The checker reads the request ID and the index of the reply only
    /* verilator lint_off UNUSEDSIGNAL */
    input reply_t                   admit_reply,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     stage_valid,
    input logic                     stage_ready,
    input logic   [      CTX_W-1:0] stage_ctx,
    input logic   [ LINE_IDX_W-1:0] stage_line,
    input logic   [     DATA_W-1:0] stage_data,
    input logic                     udp_valid,
    input logic                     check_valid,
    input logic   [            3:0] admit_count,
    input logic   [        CTX_W:0] free_count,
    input logic                     batch_hold,
    input logic                     batch_claim,
    input logic                     batch_done,
    input logic                     batch_go,
    input logic                     batch_waiting,
    input logic   [BATCH_CNT_W-1:0] batch_extra,
    input logic                     snap_valid,
    input logic                     snap_idle,
    input logic                     issue_valid,
    input logic                     check_multi,
    input logic                     check_batch_len,
    input logic   [BATCH_IDX_W-1:0] check_slot,
    input logic                     check_last,
    input logic   [           15:0] check_udp_len,
    input logic                     push_valid,
    input logic                     push_multi,
    input logic   [BATCH_IDX_W-1:0] push_slot,
    input logic                     push_last,
    input logic                     push_drop,
    input logic   [BATCH_IDX_W-1:0] push_group,
    input logic   [     HASH_W-1:0] push_hash,
    input logic   [   GEOM_MAX-1:0] snap_mask,
    input logic                     inflight_inc,
    input logic                     inflight_dec,
    input logic   [  BATCH_CNT_W:0] inflight_pending,
    input logic                     snap_batch,
    input logic                     pipe_busy
);

  logic [NUM_CTX-1:0] owned;
  logic [NUM_CTX-1:0] staged;
  logic [        4:0] claimed;

  // Track the contexts owned between claim and admission
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned   <= '0;
      staged  <= '0;
      claimed <= '0;
    end else begin
      if (claim) begin
        owned[free_ctx]  <= 1'b1;
        staged[free_ctx] <= 1'b0;
      end
      if (stage_valid && stage_ready) begin
        staged[stage_ctx] <= 1'b1;
      end
      if (admit_valid) begin
        owned[admit_ctx] <= 1'b0;
      end
      claimed <= claimed + 5'(claim) - 5'(admit_valid);
    end
  end

  // Ready and valid stay low in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mac_rx_tready);
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !stage_valid && !admit_valid);

  // Claim only an offered context, on an accepted first beat or for the keys of a batch
  a_claim_offered :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> free_valid && (mac_rx_tvalid &&
      mac_rx_tready || batch_claim));
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> !owned[free_ctx]);

  // Admit each claimed context once, after its image lines
  a_admit_owned :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> owned[admit_ctx]);
  a_claim_bound :
  assert property (@(posedge clk) disable iff (!rst_n) claimed <= 5'd8);
  a_stage_owned :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> owned[stage_ctx]);

  // Hold a staging write until it is taken
  a_stage_hold :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid && !stage_ready |=>
      stage_valid && $stable(
      stage_ctx
  ) && $stable(
      stage_line
  ) && $stable(
      stage_data
  ));

  // Keep one sum per frame. It meets the first key of a frame, or comes earlier when a
  // batch waited for its contexts.
  logic sum_ahead;
  logic check_first;

  assign check_first = check_valid && push_slot == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_ahead <= 1'b0;
    end else if (udp_valid != check_first) begin
      sum_ahead <= udp_valid;
    end
  end

  a_sum_once :
  assert property (@(posedge clk) disable iff (!rst_n) udp_valid |-> !sum_ahead || check_first);
  a_sum_first :
  assert property (@(posedge clk) disable iff (!rst_n) check_first |-> udp_valid || sum_ahead);
  a_sum_single :
  assert property (@(posedge clk) disable iff (!rst_n) check_first && push_last |-> udp_valid);
  a_sum_keys :
  assert property (@(posedge clk) disable iff (!rst_n) udp_valid |-> check_first || !check_valid);

  // Hold the MAC stream and the frame starts while a batch is in the check stage
  a_hold_tready :
  assert property (@(posedge clk) disable iff (!rst_n) batch_hold |-> !mac_rx_tready);
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) batch_done |-> batch_hold);
  a_snap_idle :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> snap_idle);

  // Start the claims of a batch only when the free contexts cover it, then claim one a cycle
  a_batch_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) batch_waiting && batch_go |->
      free_count >= (CTX_W + 1)'(batch_extra));
  a_batch_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) batch_claim |-> free_valid);
  a_batch_claims_alone :
  assert property (@(posedge clk) disable iff (!rst_n) batch_claim |-> !mac_rx_tready);

  // Mark the last key of a batch from the UDP length, apart from the issue count
  logic check_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_live <= 1'b0;
    end else begin
      check_live <= issue_valid;
    end
  end

  a_last_key :
  assert property (@(posedge clk) disable iff (!rst_n) check_live && check_multi &&
      check_batch_len && check_slot != '0 |-> check_last ==
      (32'(check_slot) + 1 == 32'(check_udp_len >> $clog2(
      BATCH_KEY_STRIDE
  ))));
  a_single_last :
  assert property (@(posedge clk) disable iff (!rst_n) check_live && !check_multi |->
      check_last && check_slot == '0);

  // Give every key of a batch the same fate
  a_batch_drop :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && push_multi &&
      push_slot != '0 |-> $past(
      push_valid && push_multi && !push_last
  ) && push_drop == $past(
      push_drop
  ));

  // Group each key with the first earlier key of its bucket under the snapshot mask
  logic [BATCH_MAX-1:0][HASH_W-1:0] batch_hash;
  logic [BATCH_IDX_W-1:0] expect_group;

  always_ff @(posedge clk) begin
    if (push_valid) begin
      batch_hash[push_slot] <= push_hash;
    end
  end

  always_comb begin
    expect_group = push_slot;
    for (int j = BATCH_MAX - 1; j >= 0; j--) begin
      if (BATCH_IDX_W'(j) < push_slot &&
          ((batch_hash[j][GEOM_MAX-1:0] ^ push_hash[GEOM_MAX-1:0]) & snap_mask) == '0) begin
        expect_group = BATCH_IDX_W'(j);
      end
    end
  end

  a_group_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && push_multi && push_slot != '0
      |-> push_group == expect_group);

  // Settle every claim once the unit is empty, with each context admitted or dropped
  a_claims_settled :
  assert property (@(posedge clk) disable iff (!rst_n) !pipe_busy && !check_live && !claim &&
      !admit_valid && admit_count == '0 |-> claimed == '0 && owned == '0);

  // Cover a batch that waits for contexts
  c_batch_waits :
  cover property (@(posedge clk) disable iff (!rst_n) batch_waiting && !batch_go);

  // Count the keys of a batch in flight from its snapshot, one per cycle, and take those of a
  // dropped frame off again; a snapshot comes only after the last count of the one before it
  a_inflight_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_dec |-> $past(
      push_valid && push_multi && push_drop
  ));
  a_inflight_pending :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid && snap_batch |->
      inflight_pending <= (BATCH_CNT_W + 1)'(1));
  a_inflight_counted :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_inc |-> $past(
      inflight_pending != '0
  ));

  // Admit the keys of a batch on consecutive cycles in index order, the last at its end
  a_batch_next :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_fields.batch.multi &&
      !admit_fields.batch.last |=> admit_valid && admit_fields.batch.multi &&
      admit_fields.batch.index == $past(
      admit_fields.batch.index
  ) + 1'b1 && admit_reply.request_id == $past(
      admit_reply.request_id
  ));
  a_batch_start :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_fields.batch.multi &&
      admit_fields.batch.index != '0 |-> $past(
      admit_valid && admit_fields.batch.multi && !admit_fields.batch.last
  ));
  a_batch_group :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_fields.batch.multi |->
      admit_fields.batch.group <= admit_fields.batch.index &&
      admit_reply.index == admit_fields.batch.index && admit_opcode == OP_MULTI_GET);
  a_batch_status :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_fields.batch.multi &&
      admit_fields.batch.index != '0 |-> admit_fields.status == $past(
      admit_fields.status
  ) && admit_fields.table_id == $past(
      admit_fields.table_id
  ));
  a_batch_first_group :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_fields.batch.multi &&
      admit_fields.batch.index == '0 |-> admit_fields.batch.group == '0);
  a_single_plain :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && !admit_fields.batch.multi
      |-> admit_fields.batch == '0 && admit_reply.index == '0 &&
      (admit_fields.drop || admit_opcode != OP_MULTI_GET));

  // Stage and count image lines for a PUT only, so never for a DELETE
  a_image_put_only :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_opcode != OP_PUT |->
      !staged[admit_ctx] && admit_fields.new_lines == '0);
  a_is_put :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |->
      admit_fields.is_put == (admit_opcode == OP_PUT));

  // Carry a condition on a PUT or DELETE only, with a zero expected version when not conditional
  a_cond_kind :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |->
      admit_cond.is_delete == (PUT_EN && admit_opcode == OP_DELETE));
  a_cond_put_delete :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_cond.conditional |->
      admit_opcode == OP_PUT || admit_opcode == OP_DELETE);
  a_cond_expected :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && !admit_cond.conditional |->
      admit_cond.expected == '0);

  // Answer a mismatch at once only for an odd expected version
  a_mismatch_odd :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && !admit_fields.drop &&
      admit_fields.status == ST_MISMATCH |-> admit_cond.conditional && admit_cond.expected[0]);
  a_odd_answered :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && !admit_fields.drop &&
      admit_cond.conditional && admit_cond.expected[0] |-> admit_fields.status != ST_OK);

  // Stage nothing and carry no condition in builds without PUT
  if (!PUT_EN) begin : g_no_put
    a_no_stage :
    assert property (@(posedge clk) disable iff (!rst_n) !stage_valid);
    a_no_cond :
    assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> admit_cond == '0);
    a_delete_unsupported :
    assert property (@(posedge clk) disable iff (!rst_n) admit_valid && !admit_fields.drop &&
        admit_opcode == OP_DELETE |-> admit_fields.status == ST_UNSUPPORTED);
  end

  // Never overfill the admission queue
  a_admit_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) admit_count <= 4'd9);

endmodule

bind ukv_rx ukv_rx_chk #(
    .PUT_EN(PUT_EN)
) u_ukv_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mac_rx_tvalid(mac_rx_tvalid),
    .mac_rx_tready(mac_rx_tready),
    .free_valid(admit.free_valid),
    .claim(admit.claim),
    .free_ctx(admit.free_ctx),
    .admit_valid(admit.admit_valid),
    .admit_ctx(admit.admit.ctx),
    .admit_fields(admit.admit),
    .admit_cond(admit.cond),
    .admit_opcode(admit.reply.opcode),
    .admit_reply(admit.reply),
    .stage_valid(stage.valid),
    .stage_ready(stage.ready),
    .stage_ctx(stage.ctx),
    .stage_line(stage.line),
    .stage_data(stage.data),
    .udp_valid(udp_valid),
    .check_valid(u_check.d8_valid),
    .admit_count(4'(u_check.queue_count)),
    .free_count(admit.free_count),
    .batch_hold(batch_hold),
    .batch_claim(batch_claim),
    .batch_done(batch_done),
    .batch_go(u_check.batch_go),
    .batch_waiting(u_check.issue_wait),
    .batch_extra(u_check.extra_count),
    .snap_valid(s2_valid && s2_last),
    .snap_idle(u_check.issue_idle),
    .issue_valid(u_check.d3_valid),
    .check_multi(u_check.d4.is_multi),
    .check_batch_len(u_check.d4_batch_len_ok),
    .check_slot(u_check.d4.slot),
    .check_last(u_check.d4.last),
    .check_udp_len(u_check.d4_udp_len),
    .push_valid(u_check.d8_valid),
    .push_multi(u_check.d8.is_multi),
    .push_slot(u_check.d8.slot),
    .push_last(u_check.d8.last),
    .push_drop(u_check.drop),
    .push_group(u_check.group),
    .push_hash(u_check.d8_hash),
    .snap_mask(u_check.d8.mask),
    .inflight_inc(evt.inflight_inc),
    .inflight_dec(evt.inflight_dec),
    .inflight_pending(u_check.inflight_pending),
    .snap_batch(u_check.snap_batch),
    .pipe_busy    (in_frame || in_valid || s2_valid || !u_check.issue_idle || u_check.d3_valid ||
                   u_check.d5_valid || u_check.d6_valid || u_check.d7_valid || u_check.d8_valid)
);
