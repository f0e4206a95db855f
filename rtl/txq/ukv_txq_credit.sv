// Transmit credit counters

module ukv_txq_credit
  import ukv_pkg::*;
#(
    parameter  int unsigned HCNT_W  = CRED_H_W + 4,
    parameter  int unsigned DCNT_W  = CRED_D_W + 4,
    localparam int unsigned DNEED_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic inc_rst_n,

    // Increments from the link core, per class
    input logic [2:0][CRED_H_W-1:0] inc_h,
    input logic [2:0][CRED_D_W-1:0] inc_d,

    // Credits of the entry picked last cycle
    input logic                     take_valid,
    input tlp_class_e               take_class,
    input logic       [DNEED_W-1:0] take_dneed,

    // Counters less the entry in flight
    output logic [2:0][  HCNT_W-1:0] avail_h,
    output logic [2:0][  DCNT_W-1:0] avail_d,
    output logic [2:0][  HCNT_W-1:0] count_h,
    output logic [2:0][  DCNT_W-1:0] count_d,
    output logic [2:0][  HCNT_W-1:0] take_h,
    output logic [2:0][  DCNT_W-1:0] take_d,
    output logic [2:0][CRED_H_W-1:0] inc_h_q,
    output logic [2:0][CRED_D_W-1:0] inc_d_q
);

  // Register the increments
  always_ff @(posedge clk) begin
    if (!inc_rst_n) begin
      inc_h_q <= '0;
      inc_d_q <= '0;
    end else begin
      inc_h_q <= inc_h;
      inc_d_q <= inc_d;
    end
  end

  for (genvar cls = 0; cls < 3; cls++) begin : g_class
    assign take_h[cls] = (take_valid && take_class == tlp_class_e'(cls)) ? HCNT_W'(1) : '0;
    assign take_d[cls] = (take_valid && take_class == tlp_class_e'(cls)) ? DCNT_W'(take_dneed) : '0;
    assign avail_h[cls] = count_h[cls] - take_h[cls];
    assign avail_d[cls] = count_d[cls] - take_d[cls];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_h[cls] <= '0;
        count_d[cls] <= '0;
      end else begin
        count_h[cls] <= avail_h[cls] + HCNT_W'(inc_h_q[cls]);
        count_d[cls] <= avail_d[cls] + DCNT_W'(inc_d_q[cls]);
      end
    end
  end

endmodule
