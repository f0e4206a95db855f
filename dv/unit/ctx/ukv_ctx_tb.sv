// Context table unit testbench wrapper

module ukv_ctx_tb
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
#(
    // Key record with the condition of a PUT or DELETE, as the top level sets it
    parameter int unsigned KEY_RD_W = KEY_REC_W + COND_W
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [     NUM_TABLES*ADDR_W-1:0] table_base,
    input logic [     NUM_TABLES*GEOM_W-1:0] table_geom,
    input logic [                      15:0] backoff_base,
    input logic [                       3:0] backoff_max,
    input logic [          ERR_BUDGET_W-1:0] error_budget,
    input logic [                      31:0] lifetime,
    input logic [NUM_TABLES*FLUSH_GEN_W-1:0] table_flush_gen,

    // Stamp counter, loaded in reset
    input  logic [STAMP_W-1:0] stamp_start,
    output logic [STAMP_W-1:0] stamp,

    // Admission
    output logic                   free_valid,
    output logic [      CTX_W-1:0] free_ctx,
    input  logic                   claim,
    input  logic                   admit_valid,
    input  logic [      CTX_W-1:0] admit_ctx,
    input  logic                   admit_drop,
    input  logic                   admit_is_put,
    input  logic [    TABLE_W-1:0] admit_table,
    input  logic [     HASH_W-1:0] admit_hash,
    input  logic [OBJ_LINES_W-1:0] admit_new_lines,
    input  logic [            2:0] admit_status,
    input  logic [  KEY_REC_W-1:0] admit_key_rec,
    input  logic                   admit_is_delete,
    input  logic                   admit_conditional,
    input  logic [  VERSION_W-1:0] admit_expected,
    input  logic [    REPLY_W-1:0] admit_reply,
    input  logic                   admit_multi,
    input  logic                   admit_last,
    input  logic [BATCH_IDX_W-1:0] admit_index,
    input  logic [BATCH_IDX_W-1:0] admit_group,
    input  logic [     GEOM_W-1:0] admit_geom,
    output logic [        CTX_W:0] free_count,

    // Cache hint, copy requests and fill requests
    input  logic                   hint_valid,
    input  logic [      CTX_W-1:0] hint_ctx,
    output logic                   copy_valid,
    output logic [      CTX_W-1:0] copy_ctx,
    output logic [    TABLE_W-1:0] copy_table,
    output logic [     HASH_W-1:0] copy_hash,
    output logic                   resp_fill_valid,
    output logic [    TABLE_W-1:0] resp_fill_table,
    output logic [     HASH_W-1:0] resp_fill_hash,
    output logic [LINE_ADDR_W-1:0] resp_fill_line_addr,
    output logic [OBJ_LINES_W-1:0] resp_fill_slot_lines,
    output logic [    STAMP_W-1:0] resp_fill_stamp,
    output logic [FLUSH_GEN_W-1:0] resp_fill_flush_gen,

    // Record reads
    input  logic                key_req_valid,
    input  logic [   CTX_W-1:0] key_req_ctx,
    output logic                key_rsp_valid,
    output logic [KEY_RD_W-1:0] key_rsp_data,
    input  logic                reply_req_valid,
    input  logic [   CTX_W-1:0] reply_req_ctx,
    output logic                reply_rsp_valid,
    output logic [ REPLY_W-1:0] reply_rsp_data,

    // Read commands
    output logic                   rd_valid,
    output logic [      CTX_W-1:0] rd_ctx,
    output logic [            1:0] rd_kind,
    output logic [    TABLE_W-1:0] rd_table,
    output logic [     ADDR_W-1:0] rd_addr,
    output logic [OBJ_LINES_W-1:0] rd_lines,
    output logic                   rd_fresh,
    output logic                   rd_locked,
    output logic                   rd_is_put,
    output logic [OBJ_LINES_W-1:0] rd_new_lines,
    output logic                   rd_charge,
    output logic                   rd_cached,

    // Verdicts
    input logic                   verdict_valid,
    input logic [      CTX_W-1:0] verdict_ctx,
    input logic [            3:0] verdict_kind,
    input logic [LINE_ADDR_W-1:0] verdict_line_addr,
    input logic [OBJ_LINES_W-1:0] verdict_lines,
    input logic [  VERSION_W-1:0] verdict_version,
    input logic [VALUE_LEN_W-1:0] verdict_value_len,
    input logic [  ATTEMPT_W-1:0] verdict_attempt,
    input logic [ SLOT_IDX_W-1:0] verdict_slot,
    input logic                   verdict_clean,

    // Replays
    output logic             replay_valid,
    input  logic             replay_ready,
    output logic [CTX_W-1:0] replay_follower,
    output logic [CTX_W-1:0] replay_leader,
    output logic             replay_fresh,
    output logic             replay_locked,
    output logic             replay_is_put,
    output logic             replay_charge,
    output logic [SIG_W-1:0] replay_sig,

    // Lock commands and events
    output logic                   lock_valid,
    output logic [      CTX_W-1:0] lock_ctx,
    output logic [            2:0] lock_op,
    output logic                   lock_is_put,
    output logic [    TABLE_W-1:0] lock_table,
    output logic [LINE_ADDR_W-1:0] lock_line_addr,
    output logic [OBJ_LINES_W-1:0] lock_lines,
    output logic [  VERSION_W-1:0] lock_version,
    output logic [    STAMP_W-1:0] lock_deadline,
    output logic                   lock_conditional,
    output logic                   lock_delete_writes,
    output logic [LINE_ADDR_W-1:0] lock_bucket_line,
    output logic [ SLOT_IDX_W-1:0] lock_slot,
    input  logic                   lock_evt_valid,
    input  logic [      CTX_W-1:0] lock_evt_ctx,
    input  logic [            2:0] lock_evt_kind,
    input  logic [  VERSION_W-1:0] lock_evt_version,

    // Responses
    output logic                   resp_valid,
    output logic [      CTX_W-1:0] resp_ctx,
    output logic [            2:0] resp_status,
    output logic [VALUE_LEN_W-1:0] resp_value_len,
    output logic [  VERSION_W-1:0] resp_version,
    input  logic                   done_valid,
    input  logic [      CTX_W-1:0] done_ctx,

    // Events
    output logic [NUM_STATS-1:0] stat_inc,
    output logic                 err_valid,
    output logic [          3:0] err_code,
    output logic [   ADDR_W-1:0] err_addr,
    output logic [         31:0] err_info,
    output logic                 inflight_inc,
    output logic [  TABLE_W-1:0] inflight_inc_table,
    output logic                 inflight_dec,
    output logic [  TABLE_W-1:0] inflight_dec_table,

    // Decision order of the event pipeline
    output logic             trace_valid,
    output logic [CTX_W-1:0] trace_ctx,
    output logic [      2:0] trace_source
);

  // Hold the clock until the bench drives reset. The bench raises the clock at
  // time zero, and with random initial values that can be a rising edge while
  // rst_n still holds a random value, which would fire the checker on random
  // state.
  logic reset_seen = 1'b0;
  logic core_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign core_clk = clk & (reset_seen | !rst_n);

  ukv_cfg_if cfg_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_admit_if admit_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_ctxrd_if #(
      .WIDTH(KEY_RD_W)
  ) key_rd_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_ctxrd_if #(
      .WIDTH(REPLY_W)
  ) reply_rd_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_rdcmd_if rdcmd_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_verdict_if verdict_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_replay_if replay_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_lock_if lock_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_resp_if resp_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_event_if evt_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_hint_if hint_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_copy_if copy_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );

  // Drive the configuration
  always_comb begin
    cfg_bus.cfg = '0;
    for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
      cfg_bus.cfg.tables[table_index].base = table_base[table_index*ADDR_W+:ADDR_W];
      cfg_bus.cfg.tables[table_index].geom = table_geom[table_index*GEOM_W+:GEOM_W];
      cfg_bus.cfg.tables[table_index].enable = 1'b1;
      cfg_bus.cfg.tables[table_index].cache_enable = 1'b1;
      cfg_bus.cfg.tables[table_index].flush_gen =
          table_flush_gen[table_index*FLUSH_GEN_W+:FLUSH_GEN_W];
    end
    cfg_bus.cfg.backoff_base = backoff_base;
    cfg_bus.cfg.backoff_max  = backoff_max;
    cfg_bus.cfg.retry_budget = RETRY_BUDGET_RESET;
    cfg_bus.cfg.error_budget = error_budget;
    cfg_bus.cfg.lifetime     = lifetime;
  end

  // Count cycles as the lock slots do, from a start value of the test
  always_ff @(posedge core_clk) begin
    if (!rst_n) begin
      stamp <= stamp_start;
    end else begin
      stamp <= stamp + 1'b1;
    end
  end

  // Flatten the paths
  assign free_valid = admit_bus.free_valid;
  assign free_ctx = admit_bus.free_ctx;
  assign admit_bus.claim = claim;
  assign admit_bus.admit_valid = admit_valid;
  assign admit_bus.admit = '{
          ctx: admit_ctx,
          drop: admit_drop,
          is_put: admit_is_put,
          table_id: admit_table,
          hash: admit_hash,
          new_lines: admit_new_lines,
          status: status_e'(admit_status),
          batch: '{
              multi: admit_multi,
              last: admit_last,
              index: admit_index,
              group: admit_group
          },
          geom: admit_geom
      };
  assign admit_bus.key_rec = admit_key_rec;
  assign admit_bus.cond = '{
          is_delete: admit_is_delete,
          conditional: admit_conditional,
          expected: admit_expected
      };
  assign admit_bus.reply = reply_t'(admit_reply);

  assign key_rd_bus.req_valid = key_req_valid;
  assign key_rd_bus.req_ctx = key_req_ctx;
  assign key_rsp_valid = key_rd_bus.rsp_valid;
  assign key_rsp_data = key_rd_bus.rsp_data;
  assign reply_rd_bus.req_valid = reply_req_valid;
  assign reply_rd_bus.req_ctx = reply_req_ctx;
  assign reply_rsp_valid = reply_rd_bus.rsp_valid;
  assign reply_rsp_data = reply_rd_bus.rsp_data;

  assign rd_valid = rdcmd_bus.valid;
  assign rd_ctx = rdcmd_bus.cmd.ctx;
  assign rd_kind = rdcmd_bus.cmd.kind;
  assign rd_table = rdcmd_bus.cmd.table_id;
  assign rd_addr = rdcmd_bus.cmd.addr;
  assign rd_lines = rdcmd_bus.cmd.lines;
  assign rd_fresh = rdcmd_bus.cmd.meta.fresh;
  assign rd_locked = rdcmd_bus.cmd.meta.locked;
  assign rd_is_put = rdcmd_bus.cmd.meta.is_put;
  assign rd_new_lines = rdcmd_bus.cmd.meta.new_lines;
  assign rd_charge = rdcmd_bus.cmd.meta.charge;
  assign rd_cached = rdcmd_bus.cmd.meta.cached;

  assign verdict_bus.valid = verdict_valid;
  assign verdict_bus.verdict = '{
          ctx: verdict_ctx,
          verdict: verdict_e'(verdict_kind),
          line_addr: verdict_line_addr,
          lines: verdict_lines,
          version: verdict_version,
          value_len: verdict_value_len,
          attempt: verdict_attempt,
          slot: verdict_slot,
          clean: verdict_clean
      };

  assign lock_valid = lock_bus.cmd_valid;
  assign lock_ctx = lock_bus.cmd.ctx;
  assign lock_op = lock_bus.cmd.op;
  assign lock_is_put = lock_bus.cmd.is_put;
  assign lock_table = lock_bus.cmd.table_id;
  assign lock_line_addr = lock_bus.cmd.line_addr;
  assign lock_lines = lock_bus.cmd.lines;
  assign lock_version = lock_bus.cmd.version;
  assign lock_deadline = lock_bus.cmd.deadline;
  assign lock_conditional = lock_bus.cmd.conditional;
  assign lock_delete_writes = lock_bus.cmd.delete_writes;
  assign lock_bucket_line = lock_bus.cmd.bucket_line;
  assign lock_slot = lock_bus.cmd.slot;
  assign lock_bus.evt_valid = lock_evt_valid;
  assign lock_bus.evt = '{
          ctx: lock_evt_ctx,
          evt: lock_evt_e'(lock_evt_kind),
          version: lock_evt_version
      };

  assign resp_valid = resp_bus.valid;
  assign resp_ctx = resp_bus.resp.ctx;
  assign resp_status = resp_bus.resp.status;
  assign resp_value_len = resp_bus.resp.value_len;
  assign resp_version = resp_bus.resp.version;
  assign resp_fill_valid = resp_bus.resp.fill.valid;
  assign resp_fill_table = resp_bus.resp.fill.table_id;
  assign resp_fill_hash = resp_bus.resp.fill.hash;
  assign resp_fill_line_addr = resp_bus.resp.fill.line_addr;
  assign resp_fill_slot_lines = resp_bus.resp.fill.slot_lines;
  assign resp_fill_stamp = resp_bus.resp.fill.stamp;
  assign resp_fill_flush_gen = resp_bus.resp.fill.flush_gen;
  assign resp_bus.done_valid = done_valid;

  assign hint_bus.valid = hint_valid;
  assign hint_bus.hint_ctx = hint_ctx;
  assign copy_valid = copy_bus.valid;
  assign copy_ctx = copy_bus.cmd.ctx;
  assign copy_table = copy_bus.cmd.table_id;
  assign copy_hash = copy_bus.cmd.hash;
  assign resp_bus.done_ctx = done_ctx;

  assign stat_inc = evt_bus.stat_inc;
  assign err_valid = evt_bus.err_valid;
  assign err_code = evt_bus.err.code;
  assign err_addr = evt_bus.err.addr;
  assign err_info = evt_bus.err.info;
  assign inflight_inc = evt_bus.inflight_inc;
  assign inflight_inc_table = evt_bus.inflight_inc_table;
  assign inflight_dec = evt_bus.inflight_dec;
  assign inflight_dec_table = evt_bus.inflight_dec_table;

  // Expose the order in which the pipeline decides, which the model follows
  assign trace_valid = u_ctx.s2_valid;
  assign trace_ctx = u_ctx.s2_ctx;
  assign trace_source = u_ctx.s2_source;

  assign free_count = admit_bus.free_count;
  assign replay_valid = replay_bus.valid;
  assign replay_bus.ready = replay_ready;
  assign replay_follower = replay_bus.follower;
  assign replay_leader = replay_bus.leader;
  assign replay_fresh = replay_bus.meta.fresh;
  assign replay_locked = replay_bus.meta.locked;
  assign replay_is_put = replay_bus.meta.is_put;
  assign replay_charge = replay_bus.meta.charge;
  assign replay_sig = replay_bus.meta.sig;

  ukv_ctx u_ctx (
      .clk     (core_clk),
      .rst_n   (rst_n),
      .stamp   (stamp),
      .cfg     (cfg_bus.unit),
      .admit   (admit_bus.ctx),
      .hint    (hint_bus.ctx),
      .copy    (copy_bus.ctx),
      .key_rd  (key_rd_bus.dst),
      .reply_rd(reply_rd_bus.dst),
      .rdcmd   (rdcmd_bus.src),
      .verdict (verdict_bus.dst),
      .replay  (replay_bus.ctx),
      .lock    (lock_bus.ctx),
      .resp    (resp_bus.ctx),
      .evt     (evt_bus.src)
  );

endmodule
