// Transmit queue entry pool

module ukv_txq_pool
  import ukv_pkg::*;
#(
    parameter  int unsigned NUM_P   = TXQ_POSTED,
    parameter  int unsigned NUM_NP  = TXQ_NONPOSTED,
    parameter  int unsigned NUM_CPL = TXQ_COMPLETION,
    localparam int unsigned ENTRIES = NUM_P + NUM_NP + NUM_CPL,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [        2:0]            alloc_valid,
    output logic [        2:0]            free_any,
    output logic [        2:0][IDX_W-1:0] free_idx,
    input  logic                          release_valid,
    input  logic [  IDX_W-1:0]            release_idx,
    input  logic                          drop_valid,
    input  logic [  IDX_W-1:0]            drop_idx,
    output logic [ENTRIES-1:0]            busy
);

  localparam int unsigned NP_BASE = NUM_P;
  localparam int unsigned CPL_BASE = NUM_P + NUM_NP;

  logic [ENTRIES-1:0] busy_q;
  logic [ENTRIES-1:0] take;
  logic [ENTRIES-1:0] give;

  assign busy = busy_q;

  // Find the lowest free entry of each partition
  always_comb begin
    free_any = '0;
    free_idx = '0;
    for (int idx = ENTRIES - 1; idx >= 0; idx--) begin
      if (!busy_q[idx]) begin
        if (idx < NP_BASE) begin
          free_any[CLASS_P] = 1'b1;
          free_idx[CLASS_P] = IDX_W'(idx);
        end else if (idx < CPL_BASE) begin
          free_any[CLASS_NP] = 1'b1;
          free_idx[CLASS_NP] = IDX_W'(idx);
        end else begin
          free_any[CLASS_CPL] = 1'b1;
          free_idx[CLASS_CPL] = IDX_W'(idx);
        end
      end
    end
  end

  // Mark taken and given-back entries, sent or discarded
  always_comb begin
    take = '0;
    give = '0;
    for (int cls = 0; cls < 3; cls++) begin
      if (alloc_valid[cls] && free_any[cls]) begin
        take[free_idx[cls]] = 1'b1;
      end
    end
    if (release_valid) begin
      give[release_idx] = 1'b1;
    end
    if (drop_valid) begin
      give[drop_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~give) | take;
    end
  end

endmodule
