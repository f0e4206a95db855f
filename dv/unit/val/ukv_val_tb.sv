// Validator unit testbench wrapper

module ukv_val_tb
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [ATTEMPT_W-1:0] retry_budget,
    input logic [         31:0] lifetime,

    // Line and done messages from the read engine
    input logic                   rd_valid,
    input logic [      CTX_W-1:0] rd_ctx,
    input logic [            1:0] rd_kind,
    input logic                   rd_fresh,
    input logic                   rd_locked,
    input logic                   rd_is_put,
    input logic                   rd_charge,
    input logic                   rd_cached,
    input logic [OBJ_LINES_W-1:0] rd_new_lines,
    input logic [      SIG_W-1:0] rd_sig,
    input logic                   rd_line_valid,
    input logic                   rd_done,
    input logic [            2:0] rd_status,
    input logic [     DATA_W-1:0] rd_data,

    // Replays of a leader's stored bucket line for a follower
    input  logic                   replay_valid,
    output logic                   replay_ready,
    input  logic [      CTX_W-1:0] replay_follower,
    input  logic [      CTX_W-1:0] replay_leader,
    input  logic                   replay_fresh,
    input  logic                   replay_locked,
    input  logic                   replay_is_put,
    input  logic                   replay_charge,
    input  logic [OBJ_LINES_W-1:0] replay_new_lines,
    input  logic [      SIG_W-1:0] replay_sig,

    // Copies from the cache
    input  logic                      copy_valid,
    output logic                      copy_ready,
    input  logic [         CTX_W-1:0] copy_ctx,
    input  logic                      copy_copied,
    input  logic [   LINE_ADDR_W-1:0] copy_line_addr,
    input  logic [   OBJ_LINES_W-1:0] copy_slot_lines,
    input  logic [CACHE_LINE_IDX_W:0] copy_lines,
    input  logic [       STAMP_W-1:0] copy_stamp,
    input  logic [        DATA_W-1:0] copy_data,

    // Request keys and conditions, written by the test and read back as the context unit does
    input logic                 key_we,
    input logic [    CTX_W-1:0] key_ctx,
    input logic [KEY_REC_W-1:0] key_rec,
    input logic                 key_delete,
    input logic                 key_conditional,
    input logic [VERSION_W-1:0] key_expected,

    // Read-only lock records, held locks and the stamp counter
    input lock_rec_t  [NUM_LOCK_SLOTS-1:0] records,
    input lock_hold_t [NUM_LOCK_SLOTS-1:0] holds,
    input logic       [       STAMP_W-1:0] stamp,

    // Verdicts and counters
    output logic                   verdict_valid,
    output logic [      CTX_W-1:0] verdict_ctx,
    output logic [            3:0] verdict_code,
    output logic [LINE_ADDR_W-1:0] verdict_line_addr,
    output logic [OBJ_LINES_W-1:0] verdict_lines,
    output logic [  VERSION_W-1:0] verdict_version,
    output logic [VALUE_LEN_W-1:0] verdict_value_len,
    output logic [  ATTEMPT_W-1:0] verdict_attempt,
    output logic [ SLOT_IDX_W-1:0] verdict_slot,
    output logic                   verdict_clean,
    output logic                   stat_attempt_fail,
    output logic                   stat_key_mismatch,
    output logic                   stat_bucket_shared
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
  ukv_rdval_if rdval_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  // The key record carries the condition in builds with PUT, as in the top
  localparam int unsigned KEY_RD_W = PUT_EN ? KEY_REC_W + COND_W : KEY_REC_W;

  ukv_ctxrd_if #(
      .WIDTH(KEY_RD_W)
  ) key_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_lockrec_if lockrec_bus (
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
  ukv_event_if evt_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_cacheval_if cacheval_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );

  // Build the settings
  always_comb begin
    cfg_bus.cfg              = '0;
    cfg_bus.cfg.retry_budget = retry_budget;
    cfg_bus.cfg.lifetime     = lifetime;
  end

  // Drive the read messages
  always_comb begin
    rdval_bus.valid              = rd_valid;
    rdval_bus.msg                = '0;
    rdval_bus.msg.ctx            = rd_ctx;
    rdval_bus.msg.kind           = rd_kind_e'(rd_kind);
    rdval_bus.msg.meta.fresh     = rd_fresh;
    rdval_bus.msg.meta.locked    = rd_locked;
    rdval_bus.msg.meta.is_put    = rd_is_put;
    rdval_bus.msg.meta.charge    = rd_charge;
    rdval_bus.msg.meta.cached    = rd_cached;
    rdval_bus.msg.meta.new_lines = rd_new_lines;
    rdval_bus.msg.meta.sig       = rd_sig;
    rdval_bus.msg.line_valid     = rd_line_valid;
    rdval_bus.msg.done           = rd_done;
    rdval_bus.msg.status         = rd_status_e'(rd_status);
    rdval_bus.msg.data           = rd_data;
  end

  // Answer key reads one cycle later, as the key RAM does, and only when asked
  logic  [KEY_RD_W-1:0] key_mem  [NUM_CTX];
  cond_t                key_cond;

  assign key_cond = '{
          is_delete: key_delete,
          conditional: key_conditional,
          expected: key_expected
      };

  always_ff @(posedge core_clk) begin
    if (key_we) begin
      key_mem[key_ctx] <= KEY_RD_W'({key_cond, key_rec});
    end
    if (key_bus.req_valid) begin
      key_bus.rsp_data <= key_mem[key_bus.req_ctx];
    end
  end

  always_ff @(posedge core_clk) begin
    if (!rst_n) begin
      key_bus.rsp_valid <= 1'b0;
    end else begin
      key_bus.rsp_valid <= key_bus.req_valid;
    end
  end

  assign lockrec_bus.rec    = records;
  assign lockrec_bus.hold   = holds;
  assign lockrec_bus.stamp  = stamp;

  // Pass the verdicts and counters out
  assign verdict_valid      = verdict_bus.valid;
  assign verdict_ctx        = verdict_bus.verdict.ctx;
  assign verdict_code       = verdict_bus.verdict.verdict;
  assign verdict_line_addr  = verdict_bus.verdict.line_addr;
  assign verdict_lines      = verdict_bus.verdict.lines;
  assign verdict_version    = verdict_bus.verdict.version;
  assign verdict_value_len  = verdict_bus.verdict.value_len;
  assign verdict_attempt    = verdict_bus.verdict.attempt;
  assign verdict_slot       = verdict_bus.verdict.slot;
  assign verdict_clean      = verdict_bus.verdict.clean;
  assign stat_attempt_fail  = evt_bus.stat_inc[STAT_ATTEMPT_FAIL];
  assign stat_key_mismatch  = evt_bus.stat_inc[STAT_KEY_MISMATCH];
  assign stat_bucket_shared = evt_bus.stat_inc[STAT_BUCKET_SHARED];

  // Drive the replays
  always_comb begin
    replay_bus.valid          = replay_valid;
    replay_bus.follower       = replay_follower;
    replay_bus.leader         = replay_leader;
    replay_bus.meta           = '0;
    replay_bus.meta.fresh     = replay_fresh;
    replay_bus.meta.locked    = replay_locked;
    replay_bus.meta.is_put    = replay_is_put;
    replay_bus.meta.charge    = replay_charge;
    replay_bus.meta.new_lines = replay_new_lines;
    replay_bus.meta.sig       = replay_sig;
  end

  assign replay_ready = replay_bus.ready;

  // Drive the copies
  always_comb begin
    cacheval_bus.valid          = copy_valid;
    cacheval_bus.msg.ctx        = copy_ctx;
    cacheval_bus.msg.copied     = copy_copied;
    cacheval_bus.msg.line_addr  = copy_line_addr;
    cacheval_bus.msg.slot_lines = copy_slot_lines;
    cacheval_bus.msg.copy_lines = copy_lines;
    cacheval_bus.msg.stamp      = copy_stamp;
    cacheval_bus.msg.data       = copy_data;
  end

  assign copy_ready = cacheval_bus.ready;

  ukv_val #(
      .PUT_EN(PUT_EN)
  ) u_val (
      .clk     (core_clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus.unit),
      .rdval   (rdval_bus.dst),
      .replay  (replay_bus.val),
      .cacheval(cacheval_bus.val),
      .key_rd  (key_bus.src),
      .lockrec (lockrec_bus.val),
      .verdict (verdict_bus.src),
      .evt     (evt_bus.src)
  );

endmodule
