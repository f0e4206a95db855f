// Event input buffers and arbitration

module ukv_ctx_events
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sources, at most one event per context at a time
    input logic                  admit_valid,
    input logic      [CTX_W-1:0] admit_ctx,
    input logic                  verdict_valid,
    input verdict_t              verdict,
    input logic                  lock_valid,
    input lock_evt_t             lock_evt,
    input logic                  done_valid,
    input logic      [CTX_W-1:0] done_ctx,
    input logic                  expire_valid,
    input logic      [CTX_W-1:0] expire_ctx,
    input logic                  wake_valid,
    input logic      [CTX_W-1:0] wake_ctx,

    // Next event for stage S0
    output logic                pick_valid,
    output logic    [CTX_W-1:0] pick_ctx,
    output source_e             pick_source,
    output logic                pick_direct,
    input  logic                take,

    // Payload read as the event leaves S0, data one cycle later
    input  logic                  read_valid,
    input  logic      [CTX_W-1:0] read_ctx,
    output verdict_t              verdict_data,
    output lock_evt_t             lock_data,

    output logic [NUM_CTX-1:0] pend_admit,
    output logic [NUM_CTX-1:0] pend_verdict,
    output logic [NUM_CTX-1:0] pend_lock,
    output logic [NUM_CTX-1:0] pend_done,
    output logic [NUM_CTX-1:0] pend_expire,
    output logic [NUM_CTX-1:0] pend_wake
);

  localparam int unsigned VERDICT_W = $bits(verdict_t);
  localparam int unsigned LOCK_EVT_W = $bits(lock_evt_t);

  logic    [   NUM_CTX-1:0] pend_other;
  logic                     wake_pick_valid;
  logic    [     CTX_W-1:0] wake_pick_ctx;
  logic                     other_pick_valid;
  logic    [     CTX_W-1:0] other_pick_ctx;
  logic    [     CTX_W-1:0] last_grant;
  logic                     direct_valid;
  logic    [     CTX_W-1:0] direct_ctx;
  source_e                  direct_source;
  logic                     direct_take;
  logic    [ VERDICT_W-1:0] verdict_rdata;
  logic    [LOCK_EVT_W-1:0] lock_rdata;

  // Hold the payloads until the event is picked
  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(VERDICT_W)
  ) u_verdict_ram (
      .clk  (clk),
      .we   (verdict_valid),
      .waddr(verdict.ctx),
      .wdata(verdict),
      .re   (read_valid),
      .raddr(read_ctx),
      .rdata(verdict_rdata)
  );

  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(LOCK_EVT_W)
  ) u_lock_ram (
      .clk  (clk),
      .we   (lock_valid),
      .waddr(lock_evt.ctx),
      .wdata(lock_evt),
      .re   (read_valid),
      .raddr(read_ctx),
      .rdata(lock_rdata)
  );

  assign verdict_data = verdict_t'(verdict_rdata);
  assign lock_data = lock_evt_t'(lock_rdata);

  // Pick a wake-up first, then rotate over the other sources
  assign pend_other = pend_admit | pend_verdict | pend_lock | pend_done | pend_expire;

  ukv_ctx_pick #(
      .WIDTH (NUM_CTX),
      .ROTATE(1'b0)
  ) u_wake_pick (
      .request(pend_wake),
      .last   ('0),
      .valid  (wake_pick_valid),
      .index  (wake_pick_ctx)
  );

  ukv_ctx_pick #(
      .WIDTH (NUM_CTX),
      .ROTATE(1'b1)
  ) u_other_pick (
      .request(pend_other),
      .last   (last_grant),
      .valid  (other_pick_valid),
      .index  (other_pick_ctx)
  );

  // Choose an arriving event, in the order of one context's events
  always_comb begin
    direct_valid  = 1'b1;
    direct_ctx    = admit_ctx;
    direct_source = SRC_ADMIT;
    if (admit_valid) begin
      direct_source = SRC_ADMIT;
    end else if (verdict_valid) begin
      direct_ctx    = verdict.ctx;
      direct_source = SRC_VERDICT;
    end else if (lock_valid) begin
      direct_ctx    = lock_evt.ctx;
      direct_source = SRC_LOCK;
    end else if (done_valid) begin
      direct_ctx    = done_ctx;
      direct_source = SRC_DONE;
    end else if (expire_valid) begin
      direct_ctx    = expire_ctx;
      direct_source = SRC_EXPIRY;
    end else begin
      direct_valid = 1'b0;
    end
  end

  // Hand the arriving event to S0 when no pending bit is set. It skips its
  // pending bit, and a verdict or lock payload is written in time for the S0 read.
  assign pick_direct = !wake_pick_valid && !other_pick_valid && direct_valid;
  assign direct_take = take && pick_direct;

  assign pick_valid = wake_pick_valid || other_pick_valid || direct_valid;
  assign pick_ctx    = wake_pick_valid ? wake_pick_ctx : other_pick_valid ? other_pick_ctx : direct_ctx;

  // Name the source of the picked context
  always_comb begin
    if (wake_pick_valid) begin
      pick_source = SRC_WAKE;
    end else if (!other_pick_valid) begin
      pick_source = direct_source;
    end else if (pend_admit[other_pick_ctx]) begin
      pick_source = SRC_ADMIT;
    end else if (pend_verdict[other_pick_ctx]) begin
      pick_source = SRC_VERDICT;
    end else if (pend_lock[other_pick_ctx]) begin
      pick_source = SRC_LOCK;
    end else if (pend_done[other_pick_ctx]) begin
      pick_source = SRC_DONE;
    end else begin
      pick_source = SRC_EXPIRY;
    end
  end

  // Set and clear the pending bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_admit   <= '0;
      pend_verdict <= '0;
      pend_lock    <= '0;
      pend_done    <= '0;
      pend_expire  <= '0;
      pend_wake    <= '0;
      last_grant   <= '0;
    end else begin
      if (take && pick_valid && !pick_direct) begin
        case (pick_source)
          SRC_ADMIT:   pend_admit[pick_ctx] <= 1'b0;
          SRC_VERDICT: pend_verdict[pick_ctx] <= 1'b0;
          SRC_LOCK:    pend_lock[pick_ctx] <= 1'b0;
          SRC_DONE:    pend_done[pick_ctx] <= 1'b0;
          SRC_EXPIRY:  pend_expire[pick_ctx] <= 1'b0;
          default:     pend_wake[pick_ctx] <= 1'b0;
        endcase
        if (!wake_pick_valid) begin
          last_grant <= pick_ctx;
        end
      end
      if (admit_valid && !(direct_take && direct_source == SRC_ADMIT)) begin
        pend_admit[admit_ctx] <= 1'b1;
      end
      if (verdict_valid && !(direct_take && direct_source == SRC_VERDICT)) begin
        pend_verdict[verdict.ctx] <= 1'b1;
      end
      if (lock_valid && !(direct_take && direct_source == SRC_LOCK)) begin
        pend_lock[lock_evt.ctx] <= 1'b1;
      end
      if (done_valid && !(direct_take && direct_source == SRC_DONE)) begin
        pend_done[done_ctx] <= 1'b1;
      end
      if (expire_valid && !(direct_take && direct_source == SRC_EXPIRY)) begin
        pend_expire[expire_ctx] <= 1'b1;
      end
      if (wake_valid) begin
        pend_wake[wake_ctx] <= 1'b1;
      end
    end
  end

endmodule
