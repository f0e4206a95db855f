// Context table checker

`ifndef UKV_CTX_LIVE_BOUND
`define UKV_CTX_LIVE_BOUND 32'd16777216
`endif

module ukv_ctx_chk
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
#(
    parameter int unsigned LIVE_BOUND = `UKV_CTX_LIVE_BOUND
) (
    input logic clk,
    input logic rst_n,

    // Admission
    input logic               free_valid,
    input logic [  CTX_W-1:0] free_ctx,
    input logic               claim,
    input logic               admit_valid,
    input logic               admit_drop,
    input logic [  CTX_W-1:0] admit_ctx,
    input logic [NUM_CTX-1:0] free_map,

    // Command paths
    input logic                 rd_valid,
    input logic     [CTX_W-1:0] rd_ctx,
    input logic                 verdict_valid,
    input logic     [CTX_W-1:0] verdict_ctx,
    input logic                 lock_cmd_valid,
    input logic     [CTX_W-1:0] lock_cmd_ctx,
    input lock_op_e             lock_cmd_op,
    input logic                 lock_evt_valid,
    input logic     [CTX_W-1:0] lock_evt_ctx,
    input logic                 resp_valid,
    input logic     [CTX_W-1:0] resp_ctx,
    input logic                 done_valid,
    input logic     [CTX_W-1:0] done_ctx,

    // Event buffers
    input logic [NUM_CTX-1:0] pend_admit,
    input logic [NUM_CTX-1:0] pend_verdict,
    input logic [NUM_CTX-1:0] pend_lock,
    input logic [NUM_CTX-1:0] pend_done,
    input logic [NUM_CTX-1:0] pend_expire,
    input logic [NUM_CTX-1:0] pend_wake,

    // Pipeline, of whose update records only some fields are checked
    input logic                     s0_go,
    input logic    [CONFLICT_W-1:0] s0_entry,
    input logic                     s1_valid,
    input logic    [CONFLICT_W-1:0] s1_entry,
    input logic                     s2_valid,
    input logic    [CONFLICT_W-1:0] s2_entry,
    input logic    [     CTX_W-1:0] s2_ctx,
    input source_e                  s2_source,
    input entry_t                   s2_entry_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input update_t                  s2_update,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     s3_valid,
    input logic    [CONFLICT_W-1:0] s3_entry,
    input logic    [     CTX_W-1:0] s3_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    input update_t                  s3_update,
    /* verilator lint_on UNUSEDSIGNAL */

    // Context and conflict state
    input ctx_ctrl_t                    ctrl         [NUM_CTX],
    input ctx_info_t [     NUM_CTX-1:0] info,
    input logic      [NUM_CONFLICT-1:0] entry_owned,
    input logic      [NUM_CONFLICT-1:0] entry_handoff,
    input logic      [NUM_CONFLICT-1:0] entry_chain,

    // Backoff wheel
    input logic             wheel_insert,
    input logic [CTX_W-1:0] wheel_ctx,
    input logic             expire_valid,
    input logic [CTX_W-1:0] expire_ctx
);

  // Shadow state
  logic [NUM_CTX-1:0] busy;
  logic [NUM_CTX-1:0] admitted;
  logic [NUM_CTX-1:0] rd_out;
  logic [NUM_CTX-1:0] lock_out;
  logic [NUM_CTX-1:0] resp_out;
  logic [NUM_CTX-1:0] in_wheel;
  logic [31:0] age[NUM_CTX];
  logic [NUM_CONFLICT-1:0] shadow_owned;
  logic [CTX_W-1:0] shadow_owner[NUM_CONFLICT];

  logic [NUM_CTX-1:0] overdue;
  logic [NUM_CTX-1:0] pend_many;
  logic [NUM_CTX-1:0] owner_bad;
  logic [NUM_CTX-1:0] lost;
  logic [7:0] wait_count[NUM_CONFLICT];
  logic [7:0] owner_count[NUM_CONFLICT];
  logic [NUM_CONFLICT-1:0] owners_many;
  logic [NUM_CONFLICT-1:0] chain_bad;
  logic [NUM_CONFLICT-1:0] flags_bad;

  // Follow contexts through their lifetime
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy         <= '0;
      admitted     <= '0;
      rd_out       <= '0;
      lock_out     <= '0;
      resp_out     <= '0;
      in_wheel     <= '0;
      shadow_owned <= '0;
      for (int index = 0; index < NUM_CTX; index++) begin
        age[index] <= '0;
      end
    end else begin
      if (claim && free_valid) begin
        busy[free_ctx] <= 1'b1;
      end
      if (admit_valid && admit_drop) begin
        busy[admit_ctx] <= 1'b0;
      end
      if (admit_valid && !admit_drop) begin
        admitted[admit_ctx] <= 1'b1;
      end
      if (s3_valid && s3_update.free) begin
        busy[s3_ctx]     <= 1'b0;
        admitted[s3_ctx] <= 1'b0;
      end
      if (rd_valid) begin
        rd_out[rd_ctx] <= 1'b1;
      end
      if (verdict_valid) begin
        rd_out[verdict_ctx] <= 1'b0;
      end
      if (lock_cmd_valid && lock_cmd_op != LK_FINISH) begin
        lock_out[lock_cmd_ctx] <= 1'b1;
      end
      if (lock_evt_valid) begin
        lock_out[lock_evt_ctx] <= 1'b0;
      end
      if (resp_valid) begin
        resp_out[resp_ctx] <= 1'b1;
      end
      if (done_valid) begin
        resp_out[done_ctx] <= 1'b0;
      end
      if (wheel_insert) begin
        in_wheel[wheel_ctx] <= 1'b1;
      end
      if (expire_valid) begin
        in_wheel[expire_ctx] <= 1'b0;
      end
      if (s3_valid && s3_update.entry_we) begin
        shadow_owned[s3_entry] <= s3_update.entry.flags.owned;
        shadow_owner[s3_entry] <= s3_update.entry.fields.owner;
      end
      for (int index = 0; index < NUM_CTX; index++) begin
        age[index] <= admitted[index] ? age[index] + 1 : '0;
      end
    end
  end

  // Evaluate the per-context and per-entry invariants
  always_comb begin
    for (int entry = 0; entry < NUM_CONFLICT; entry++) begin
      wait_count[entry]  = '0;
      owner_count[entry] = '0;
    end
    for (int index = 0; index < NUM_CTX; index++) begin
      logic [CONFLICT_W-1:0] entry;
      entry = info[index].hash[CONFLICT_W-1:0];
      overdue[index] = age[index] >= LIVE_BOUND;
      pend_many[index] = !$onehot0(
          {
            pend_admit[index],
            pend_verdict[index],
            pend_lock[index],
            pend_done[index],
            pend_expire[index],
            pend_wake[index]
          }
      );
      owner_bad[index] = ctrl[index].owner &&
          !(shadow_owned[entry] && shadow_owner[entry] == CTX_W'(index));
      lost[index] =
          !$onehot({busy[index], free_map[index], free_valid && free_ctx == CTX_W'(index)});
      if (ctrl[index].phase == PH_WAIT) begin
        wait_count[entry] = wait_count[entry] + 1'b1;
      end
      if (ctrl[index].owner) begin
        owner_count[entry] = owner_count[entry] + 1'b1;
      end
    end
    for (int entry = 0; entry < NUM_CONFLICT; entry++) begin
      owners_many[entry] = owner_count[entry] > 8'd1;
      chain_bad[entry] = (wait_count[entry] != '0) != entry_chain[entry];
      flags_bad[entry] = (entry_chain[entry] && !(entry_owned[entry] || entry_handoff[entry])) ||
          (entry_owned[entry] && entry_handoff[entry]) ||
          (entry_owned[entry] != shadow_owned[entry]);
    end
  end

  // Offer and free
  a_claim_offered :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> free_valid)
  else $error("claim without an offered context");

  a_offer_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !busy[free_ctx])
  else $error("free list offers busy context %0d", free_ctx);

  a_admit_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_valid |-> busy[admit_ctx] && !admitted[admit_ctx])
  else $error("admission of context %0d that was not claimed", admit_ctx);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.free |-> busy[s3_ctx] && !free_map[s3_ctx])
  else $error("context %0d freed twice", s3_ctx);

  a_no_lost_context :
  assert property (@(posedge clk) disable iff (!rst_n) lost == '0)
  else $error("context neither busy nor free: %h", lost);

  a_live :
  assert property (@(posedge clk) disable iff (!rst_n) overdue == '0)
  else $error("context not freed within %0d cycles: %h", LIVE_BOUND, overdue);

  // One command per context per path
  a_rd_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> !rd_out[rd_ctx] && !lock_out[rd_ctx] && !resp_out[rd_ctx] && admitted[rd_ctx])
  else $error("second command for context %0d (read)", rd_ctx);

  a_lock_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_cmd_valid |-> !rd_out[lock_cmd_ctx] && !lock_out[lock_cmd_ctx] &&
          !resp_out[lock_cmd_ctx] && admitted[lock_cmd_ctx])
  else $error("second command for context %0d (lock)", lock_cmd_ctx);

  a_resp_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid |-> !rd_out[resp_ctx] && !lock_out[resp_ctx] && !resp_out[resp_ctx] &&
          admitted[resp_ctx])
  else $error("second command for context %0d (response)", resp_ctx);

  a_verdict_expected :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> rd_out[verdict_ctx])
  else $error("verdict for context %0d without a read", verdict_ctx);

  a_lock_evt_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lock_evt_valid |-> lock_out[lock_evt_ctx])
  else $error("lock event for context %0d without a command", lock_evt_ctx);

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> resp_out[done_ctx])
  else $error("response done for context %0d without a response", done_ctx);

  a_pending_single :
  assert property (@(posedge clk) disable iff (!rst_n) pend_many == '0)
  else $error("context with two pending events: %h", pend_many);

  // Interlock
  a_interlock_s0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s0_go |-> !(s1_valid && s1_entry == s0_entry) && !(s2_valid && s2_entry == s0_entry) &&
          !(s3_valid && s3_entry == s0_entry))
  else $error("event leaves S0 on entry %0d still in the pipeline", s0_entry);

  a_interlock_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s1_valid && s2_valid && s1_entry == s2_entry) &&
      !(s1_valid && s3_valid && s1_entry == s3_entry) &&
      !(s2_valid && s3_valid && s2_entry == s3_entry))
  else $error("two events on one conflict entry in S1 to S3");

  // Conflict entries and chains
  a_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_update.entry_we && s3_update.entry.flags.owned && shadow_owned[s3_entry]
      |-> s3_update.entry.fields.owner == shadow_owner[s3_entry])
  else $error("entry %0d taken over while owned", s3_entry);

  a_one_owner_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) owners_many == '0)
  else $error("two contexts own one conflict entry: %h", owners_many);

  // Each decision keeps the owner of an owned entry and moves the owner flag with the entry
  a_decide_no_takeover :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.entry_we && s2_update.entry.flags.owned && s2_entry_data.flags.owned
      |-> s2_update.entry.fields.owner == s2_entry_data.fields.owner)
  else $error("decision hands owned entry %0d to context %0d", s2_entry, s2_ctx);

  a_decide_owner_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.ctrl.owner |->
      (s2_update.entry_we ? s2_update.entry.flags.owned && s2_update.entry.fields.owner == s2_ctx
                          : s2_entry_data.flags.owned && s2_entry_data.fields.owner == s2_ctx))
  else $error("context %0d keeps the owner flag without owning entry %0d", s2_ctx, s2_entry);

  a_decide_owner_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.entry_we && s2_entry_data.flags.owned &&
      s2_entry_data.fields.owner == s2_ctx && !s2_update.entry.flags.owned |-> !s2_update.ctrl.owner)
  else $error("entry %0d freed while context %0d keeps the owner flag", s2_entry, s2_ctx);

  a_owner_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) owner_bad == '0)
  else $error("owner flag without matching entry: %h", owner_bad);

  a_entry_flags :
  assert property (@(posedge clk) disable iff (!rst_n) flags_bad == '0)
  else $error("inconsistent entry flags: %h", flags_bad);

  a_chain_waiters :
  assert property (@(posedge clk) disable iff (!rst_n) chain_bad == '0)
  else $error("chain flag disagrees with waiting contexts: %h", chain_bad);

  a_wake_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_source == SRC_WAKE |-> s2_entry_data.flags.chain &&
          !s2_entry_data.flags.owned && s2_entry_data.fields.head == s2_ctx &&
          ctrl[s2_ctx].phase == PH_WAIT)
  else $error("wake-up of context %0d that is not the chain head", s2_ctx);

  a_append_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_update.append && s2_entry_data.flags.chain |->
          ctrl[s2_entry_data.fields.tail].phase == PH_WAIT &&
          info[s2_entry_data.fields.tail].hash[CONFLICT_W-1:0] == s2_entry)
  else $error("append behind a tail that is not waiting on entry %0d", s2_entry);

  // Backoff wheel
  a_wheel_single :
  assert property (@(posedge clk) disable iff (!rst_n) wheel_insert |-> !in_wheel[wheel_ctx])
  else $error("context %0d inserted twice into the wheel", wheel_ctx);

  a_wheel_expire :
  assert property (@(posedge clk) disable iff (!rst_n) expire_valid |-> in_wheel[expire_ctx])
  else $error("expiry of context %0d that is not waiting", expire_ctx);

  // Quiet outputs in reset and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !free_valid && !rd_valid && !lock_cmd_valid &&
      !resp_valid)
  else $error("output valid during or right after reset");

  c_wake :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_source == SRC_WAKE);
  c_append :
  cover property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_update.append);
  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) s1_valid && !s0_go);
  c_expire_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      expire_valid ##1 expire_valid ##1 expire_valid);

endmodule

bind ukv_ctx ukv_ctx_chk u_ctx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .free_valid    (admit.free_valid),
    .free_ctx      (admit.free_ctx),
    .claim         (admit.claim),
    .admit_valid   (admit.admit_valid),
    .admit_drop    (admit.admit.drop),
    .admit_ctx     (admit.admit.ctx),
    .free_map      (free_map),
    .rd_valid      (rdcmd.valid),
    .rd_ctx        (rdcmd.cmd.ctx),
    .verdict_valid (verdict.valid),
    .verdict_ctx   (verdict.verdict.ctx),
    .lock_cmd_valid(lock.cmd_valid),
    .lock_cmd_ctx  (lock.cmd.ctx),
    .lock_cmd_op   (lock.cmd.op),
    .lock_evt_valid(lock.evt_valid),
    .lock_evt_ctx  (lock.evt.ctx),
    .resp_valid    (resp.valid),
    .resp_ctx      (resp.resp.ctx),
    .done_valid    (resp.done_valid),
    .done_ctx      (resp.done_ctx),
    .pend_admit    (pend_admit),
    .pend_verdict  (pend_verdict),
    .pend_lock     (pend_lock),
    .pend_done     (pend_done),
    .pend_expire   (pend_expire),
    .pend_wake     (pend_wake),
    .s0_go         (s0_go),
    .s0_entry      (s0_entry),
    .s1_valid      (s1_valid),
    .s1_entry      (s1_entry),
    .s2_valid      (s2_valid),
    .s2_entry      (s2_entry),
    .s2_ctx        (s2_ctx),
    .s2_source     (s2_source),
    .s2_entry_data (s2_entry_data),
    .s2_update     (s2_update),
    .s3_valid      (s3_valid),
    .s3_entry      (s3_entry),
    .s3_ctx        (s3_ctx),
    .s3_update     (s3_update),
    .ctrl          (ctrl),
    .info          (info),
    .entry_owned   (entry_owned),
    .entry_handoff (entry_handoff),
    .entry_chain   (entry_chain),
    .wheel_insert  (s3_valid && s3_update.backoff),
    .wheel_ctx     (s3_ctx),
    .expire_valid  (expire_valid),
    .expire_ctx    (expire_ctx)
);
