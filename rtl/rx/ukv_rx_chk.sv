// Receive unit assertions

module ukv_rx_chk
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  mac_rx_tvalid,
    input logic                  mac_rx_tready,
    input logic                  free_valid,
    input logic                  claim,
    input logic [     CTX_W-1:0] free_ctx,
    input logic                  admit_valid,
    input logic [     CTX_W-1:0] admit_ctx,
    input logic                  stage_valid,
    input logic                  stage_ready,
    input logic [     CTX_W-1:0] stage_ctx,
    input logic [LINE_IDX_W-1:0] stage_line,
    input logic [    DATA_W-1:0] stage_data,
    input logic                  udp_valid,
    input logic                  check_valid,
    input logic [           3:0] admit_count
);

  logic [NUM_CTX-1:0] owned;
  logic [        4:0] claimed;

  // Track the contexts owned between claim and admission
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned   <= '0;
      claimed <= '0;
    end else begin
      if (claim) begin
        owned[free_ctx] <= 1'b1;
      end
      if (admit_valid) begin
        owned[admit_ctx] <= 1'b0;
      end
      claimed <= claimed + 5'(claim) - 5'(admit_valid);
    end
  end

  // Ready and valid stay low in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mac_rx_tready);
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !stage_valid && !admit_valid);

  // Claim only an offered context on an accepted beat
  a_claim_offered :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> free_valid && mac_rx_tvalid &&
      mac_rx_tready);
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> !owned[free_ctx]);

  // Admit each claimed context once, after its image lines
  a_admit_owned :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> owned[admit_ctx]);
  a_claim_bound :
  assert property (@(posedge clk) disable iff (!rst_n) claimed <= 5'd8);
  a_stage_owned :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> owned[stage_ctx]);

  // Hold a staging write until it is taken
  a_stage_hold :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid && !stage_ready |=>
      stage_valid && $stable(
      stage_ctx
  ) && $stable(
      stage_line
  ) && $stable(
      stage_data
  ));

  // Keep the sum and the frame checks aligned
  a_sum_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) udp_valid == check_valid);

  // Stage nothing in builds without PUT
  if (!PUT_EN) begin : g_no_put
    a_no_stage :
    assert property (@(posedge clk) disable iff (!rst_n) !stage_valid);
  end

  // Never overfill the admission queue
  a_admit_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) admit_count <= 4'd9);

endmodule

bind ukv_rx ukv_rx_chk #(
    .PUT_EN(PUT_EN)
) u_ukv_rx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .mac_rx_tvalid(mac_rx_tvalid),
    .mac_rx_tready(mac_rx_tready),
    .free_valid   (admit.free_valid),
    .claim        (admit.claim),
    .free_ctx     (admit.free_ctx),
    .admit_valid  (admit.admit_valid),
    .admit_ctx    (admit.admit.ctx),
    .stage_valid  (stage.valid),
    .stage_ready  (stage.ready),
    .stage_ctx    (stage.ctx),
    .stage_line   (stage.line),
    .stage_data   (stage.data),
    .udp_valid    (udp_valid),
    .check_valid  (u_check.d8_valid),
    .admit_count  (4'(u_check.queue_count))
);
