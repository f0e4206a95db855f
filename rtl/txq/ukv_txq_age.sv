// Transmit queue age matrix

module ukv_txq_age
  import ukv_pkg::*;
#(
    parameter  int unsigned NUM_P   = TXQ_POSTED,
    parameter  int unsigned NUM_NP  = TXQ_NONPOSTED,
    parameter  int unsigned NUM_CPL = TXQ_COMPLETION,
    localparam int unsigned ENTRIES = NUM_P + NUM_NP + NUM_CPL,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               commit_valid,
    input  logic [  IDX_W-1:0] commit_idx,
    input  logic [ENTRIES-1:0] ready_vec,
    output logic [ENTRIES-1:0] head_vec,
    input  logic [ENTRIES-1:0] elig_vec,
    output logic [ENTRIES-1:0] pick_vec
);

  // older_q[i][j] is set when entry j was committed before entry i
  logic [ENTRIES-1:0] older_q   [ENTRIES];
  logic [ENTRIES-1:0] same_class[ENTRIES];

  function automatic tlp_class_e class_of(input int unsigned idx);
    if (idx < NUM_P) begin
      return CLASS_P;
    end else if (idx < NUM_P + NUM_NP) begin
      return CLASS_NP;
    end
    return CLASS_CPL;
  endfunction

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_row
    for (genvar other = 0; other < ENTRIES; other++) begin : g_col
      assign same_class[entry][other] = class_of(entry) == class_of(other);
    end

    // Make a new entry younger than all others
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        older_q[entry] <= '0;
      end else if (commit_valid) begin
        if (commit_idx == IDX_W'(entry)) begin
          older_q[entry] <= ~(ENTRIES'(1) << entry);
        end else begin
          older_q[entry][commit_idx] <= 1'b0;
        end
      end
    end

    // Pick the oldest ready entry of each class and the oldest eligible one
    assign head_vec[entry] = ready_vec[entry] && !(|(ready_vec & older_q[entry] & same_class[entry]));
    assign pick_vec[entry] = elig_vec[entry] && !(|(elig_vec & older_q[entry]));
  end

endmodule
