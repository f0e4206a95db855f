// Transmit queue dependency matrix

module ukv_txq_dep
  import ukv_pkg::*;
#(
    parameter  bit          IDO_EN  = 1'b1,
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
    input  logic               commit_ro,
    input  logic               commit_ido,
    input  logic [       15:0] commit_ord_id,
    input  logic [ENTRIES-1:0] waiting,
    input  logic [ENTRIES-1:0] leave,
    output logic [ENTRIES-1:0] row_clear
);

  logic [ENTRIES-1:0] row_q  [ENTRIES];
  logic [ENTRIES-1:0] new_row[      3];

  function automatic tlp_class_e class_of(input int unsigned idx);
    if (idx < NUM_P) begin
      return CLASS_P;
    end else if (idx < NUM_P + NUM_NP) begin
      return CLASS_NP;
    end
    return CLASS_CPL;
  endfunction

  // Compare the new entry against every older waiting entry
  if (IDO_EN) begin : g_ido
    logic [15:0] ord_id_q[ENTRIES];

    always_comb begin
      for (int cls = 0; cls < 3; cls++) begin
        for (int older = 0; older < ENTRIES; older++) begin
          new_row[cls][older] = waiting[older] && !leave[older] && ord_must_wait(
            tlp_class_e'(cls),
            commit_ro,
            commit_ido,
            commit_ord_id,
            class_of(
              older
            ),
            ord_id_q[older]
          );
        end
      end
    end

    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_id
      always_ff @(posedge clk) begin
        if (commit_valid && commit_idx == IDX_W'(entry)) begin
          ord_id_q[entry] <= commit_ord_id;
        end
      end
    end
  end else begin : g_no_ido
    // Ordering IDs are not compared without IDO
    logic unused_ido;

    assign unused_ido = ^{commit_ido, commit_ord_id};

    always_comb begin
      for (int cls = 0; cls < 3; cls++) begin
        for (int older = 0; older < ENTRIES; older++) begin
          new_row[cls][older] = waiting[older] && !leave[older] &&
              ord_must_wait(tlp_class_e'(cls), commit_ro, 1'b0, '0, class_of(older), '0);
        end
      end
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_row
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        row_q[entry] <= '0;
      end else if (commit_valid && commit_idx == IDX_W'(entry)) begin
        row_q[entry] <= new_row[class_of(entry)];
      end else begin
        row_q[entry] <= row_q[entry] & ~leave;
      end
    end

    assign row_clear[entry] = ~|row_q[entry];
  end

endmodule
