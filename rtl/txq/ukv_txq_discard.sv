// Transmit queue discard of cancelled lock CAS entries

module ukv_txq_discard
  import ukv_pkg::*;
#(
    parameter  int unsigned NUM_P   = TXQ_POSTED,
    parameter  int unsigned NUM_NP  = TXQ_NONPOSTED,
    parameter  int unsigned NUM_CPL = TXQ_COMPLETION,
    localparam int unsigned ENTRIES = NUM_P + NUM_NP + NUM_CPL,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned LOCK_W  = LOCK_GEN_W + LOCK_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // Cancel bits of the lock slots
    input logic [NUM_LOCK_SLOTS-1:0] cancel,

    // Committed entry
    input logic             commit_valid,
    input logic [IDX_W-1:0] commit_idx,
    input logic [TAG_W-1:0] commit_tag,

    // Entries to discard, and the entry the scheduler removed
    output logic [ENTRIES-1:0] entry_cancel,
    input  logic               drop_valid,
    input  logic [  IDX_W-1:0] drop_idx,

    // Notice of the removed CAS
    output logic             discard_valid,
    output logic [TAG_W-1:0] discard_tag
);

  logic [NUM_LOCK_SLOTS-1:0] cancel_q;
  logic [        NUM_NP-1:0] lock_q;
  logic [        LOCK_W-1:0] lock_tag_q[NUM_NP];
  logic [        LOCK_W-1:0] drop_tag;

  // Register the cancel bits on entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_q <= '0;
    end else begin
      cancel_q <= cancel;
    end
  end

  // Keep the generation and slot of every non-posted entry with a lock tag
  for (genvar entry = 0; entry < NUM_NP; entry++) begin : g_entry
    logic commit_here;

    assign commit_here = commit_valid && (commit_idx == IDX_W'(NUM_P + entry));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lock_q[entry] <= 1'b0;
      end else if (commit_here) begin
        lock_q[entry] <= commit_tag[TAG_W-1-:2] == TAG_LOCK;
      end
    end

    always_ff @(posedge clk) begin
      if (commit_here) begin
        lock_tag_q[entry] <= commit_tag[LOCK_W-1:0];
      end
    end

    assign entry_cancel[NUM_P+entry] = lock_q[entry] && cancel_q[lock_tag_q[entry][LOCK_SLOT_W-1:0]];
  end

  assign entry_cancel[NUM_P-1:0] = '0;
  assign entry_cancel[ENTRIES-1:NUM_P+NUM_NP] = '0;

  // Send the tag of the removed entry back to the lock unit
  always_comb begin
    drop_tag = '0;
    for (int entry = 0; entry < NUM_NP; entry++) begin
      if (drop_idx == IDX_W'(NUM_P + entry)) begin
        drop_tag = lock_tag_q[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_valid <= 1'b0;
    end else begin
      discard_valid <= drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    discard_tag <= {TAG_LOCK, drop_tag};
  end

endmodule
