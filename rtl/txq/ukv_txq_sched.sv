// Transmit queue scheduler

module ukv_txq_sched
  import ukv_pkg::*;
#(
    parameter  bit          IDO_EN  = 1'b1,
    parameter  int unsigned NUM_P   = TXQ_POSTED,
    parameter  int unsigned NUM_NP  = TXQ_NONPOSTED,
    parameter  int unsigned NUM_CPL = TXQ_COMPLETION,
    parameter  int unsigned HCNT_W  = CRED_H_W + 4,
    parameter  int unsigned DCNT_W  = CRED_D_W + 4,
    localparam int unsigned ENTRIES = NUM_P + NUM_NP + NUM_CPL,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned DNEED_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic inc_rst_n,

    // Committed entry
    input logic               commit_valid,
    input logic [  IDX_W-1:0] commit_idx,
    input logic               commit_ro,
    input logic               commit_ido,
    input logic [       15:0] commit_ord_id,
    input logic [DNEED_W-1:0] commit_dneed,

    // Credit increments per class
    input logic [2:0][CRED_H_W-1:0] inc_h,
    input logic [2:0][CRED_D_W-1:0] inc_d,

    // Entries to remove without sending
    input logic [ENTRIES-1:0] entry_cancel,

    // Pick, handed to the sequencer unless it is a discard
    input  logic             seq_ready,
    output logic             pick_valid,
    output logic             pick_discard,
    output logic             pick_send,
    output logic [IDX_W-1:0] pick_idx,
    output logic             drop_valid,
    output logic [IDX_W-1:0] drop_idx,

    // State seen by the checker
    output logic [ENTRIES-1:0]               waiting,
    output logic                             picked_valid,
    output logic [  IDX_W-1:0]               picked_idx,
    output logic [        2:0][  HCNT_W-1:0] count_h,
    output logic [        2:0][  DCNT_W-1:0] count_d,
    output logic [        2:0][  HCNT_W-1:0] take_h,
    output logic [        2:0][  DCNT_W-1:0] take_d,
    output logic [        2:0][CRED_H_W-1:0] inc_h_q,
    output logic [        2:0][CRED_D_W-1:0] inc_d_q
);

  logic       [ENTRIES-1:0]             waiting_q;
  logic       [DNEED_W-1:0]             dneed_q          [ENTRIES];
  logic       [ENTRIES-1:0]             commit_vec;
  logic       [ENTRIES-1:0]             leave;
  logic       [ENTRIES-1:0]             row_clear;
  logic       [ENTRIES-1:0]             ready_vec;
  logic       [ENTRIES-1:0]             head_vec;
  logic       [ENTRIES-1:0]             credit_ok;
  logic       [ENTRIES-1:0]             elig_q;
  logic       [ENTRIES-1:0]             discard_cand;
  logic       [ENTRIES-1:0]             discard_q;
  logic       [ENTRIES-1:0]             elig_pick;
  logic       [ENTRIES-1:0]             oldest_vec;
  logic       [ENTRIES-1:0]             pick_vec;
  logic       [        2:0]             class_block;
  logic       [        2:0][HCNT_W-1:0] avail_h;
  logic       [        2:0][DCNT_W-1:0] avail_d;

  logic                                 picked_q;
  logic                                 picked_take_q;
  logic                                 picked_discard_q;
  logic       [  IDX_W-1:0]             picked_idx_q;
  logic       [ENTRIES-1:0]             picked_vec_q;
  tlp_class_e                           picked_class_q;
  logic       [DNEED_W-1:0]             picked_dneed_q;
  logic       [  IDX_W-1:0]             oldest_idx;
  tlp_class_e                           oldest_class;
  logic       [DNEED_W-1:0]             oldest_dneed;
  logic                                 oldest_discard;
  tlp_class_e                           pick_class;
  logic       [DNEED_W-1:0]             pick_dneed;

  function automatic tlp_class_e class_of(input int unsigned idx);
    if (idx < NUM_P) begin
      return CLASS_P;
    end else if (idx < NUM_P + NUM_NP) begin
      return CLASS_NP;
    end
    return CLASS_CPL;
  endfunction

  assign waiting = waiting_q;
  assign picked_valid = picked_q;
  assign picked_idx = picked_idx_q;

  // Track waiting entries
  assign commit_vec = commit_valid ? (ENTRIES'(1) << commit_idx) : '0;
  assign leave = picked_q ? picked_vec_q : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= (waiting_q & ~leave) | commit_vec;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_need
    always_ff @(posedge clk) begin
      if (commit_vec[entry]) begin
        dneed_q[entry] <= commit_dneed;
      end
    end
  end

  ukv_txq_dep #(
      .IDO_EN (IDO_EN),
      .NUM_P  (NUM_P),
      .NUM_NP (NUM_NP),
      .NUM_CPL(NUM_CPL)
  ) u_dep (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit_valid (commit_valid),
      .commit_idx   (commit_idx),
      .commit_ro    (commit_ro),
      .commit_ido   (commit_ido),
      .commit_ord_id(commit_ord_id),
      .waiting      (waiting_q),
      .leave        (leave),
      .row_clear    (row_clear)
  );

  ukv_txq_age #(
      .NUM_P  (NUM_P),
      .NUM_NP (NUM_NP),
      .NUM_CPL(NUM_CPL)
  ) u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit_valid(commit_valid),
      .commit_idx  (commit_idx),
      .ready_vec   (ready_vec),
      .head_vec    (head_vec),
      .elig_vec    (elig_pick),
      .pick_vec    (oldest_vec)
  );

  ukv_txq_credit #(
      .HCNT_W(HCNT_W),
      .DCNT_W(DCNT_W)
  ) u_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_rst_n (inc_rst_n),
      .inc_h     (inc_h),
      .inc_d     (inc_d),
      .take_valid(picked_take_q),
      .take_class(picked_class_q),
      .take_dneed(picked_dneed_q),
      .avail_h   (avail_h),
      .avail_d   (avail_d),
      .count_h   (count_h),
      .count_d   (count_d),
      .take_h    (take_h),
      .take_d    (take_d),
      .inc_h_q   (inc_h_q),
      .inc_d_q   (inc_d_q)
  );

  // Grant credits only to the oldest order-ready entry of each class
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_elig
    assign ready_vec[entry] = waiting_q[entry] && !leave[entry] && row_clear[entry];
    assign credit_ok[entry] = (avail_h[class_of(
        entry
    )] != '0) && (avail_d[class_of(
        entry
    )] >= DCNT_W'(dneed_q[entry]));
  end

  // A cancelled entry is eligible at once, without credits and whatever it waits for, because
  // it leaves without being sent
  assign discard_cand = waiting_q & ~leave & entry_cancel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elig_q    <= '0;
      discard_q <= '0;
    end else begin
      elig_q    <= (head_vec & credit_ok) | discard_cand;
      discard_q <= discard_cand;
    end
  end

  // Skip the class picked last cycle, its credits are not yet taken
  for (genvar cls = 0; cls < 3; cls++) begin : g_block
    assign class_block[cls] = picked_q && picked_class_q == tlp_class_e'(cls);
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_pick
    assign elig_pick[entry] = elig_q[entry] && !class_block[class_of(entry)];
  end

  always_comb begin
    oldest_idx     = '0;
    oldest_class   = CLASS_P;
    oldest_dneed   = '0;
    oldest_discard = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (oldest_vec[entry]) begin
        oldest_idx     = IDX_W'(entry);
        oldest_class   = class_of(entry);
        oldest_dneed   = dneed_q[entry];
        oldest_discard = discard_q[entry];
      end
    end
  end

  // Gate the pick with seq_ready after the age matrix. The sequencer's ready
  // arrives late, and gating every entry alike picks the same entry.
  assign pick_valid   = seq_ready && |elig_pick;
  assign pick_discard = seq_ready && oldest_discard;
  assign pick_send    = seq_ready && |elig_pick && !oldest_discard;
  assign pick_vec     = seq_ready ? oldest_vec : '0;
  assign pick_idx     = seq_ready ? oldest_idx : '0;
  assign pick_class   = seq_ready ? oldest_class : CLASS_P;
  assign pick_dneed   = seq_ready ? oldest_dneed : '0;

  // A discard leaves and blocks its class like a send, but takes no credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      picked_q <= 1'b0;
      picked_take_q <= 1'b0;
      picked_discard_q <= 1'b0;
      picked_idx_q <= '0;
      picked_vec_q <= '0;
      picked_class_q <= CLASS_P;
      picked_dneed_q <= '0;
    end else begin
      picked_q <= pick_valid;
      picked_take_q <= pick_send;
      picked_discard_q <= pick_discard;
      picked_idx_q <= pick_idx;
      picked_vec_q <= pick_vec;
      picked_class_q <= pick_class;
      picked_dneed_q <= pick_dneed;
    end
  end

  // Give a discarded entry back to the pool
  assign drop_valid = picked_discard_q;
  assign drop_idx   = picked_idx_q;

endmodule
