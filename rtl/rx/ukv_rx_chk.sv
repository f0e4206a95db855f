// Receive unit assertions

module ukv_rx_chk
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    mac_rx_tvalid,
    input logic                    mac_rx_tready,
    input logic                    free_valid,
    input logic                    claim,
    input logic   [     CTX_W-1:0] free_ctx,
    input logic                    admit_valid,
    input logic   [     CTX_W-1:0] admit_ctx,
    // The checker looks at a few admission fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input admit_t                  admit_fields,
    /* verilator lint_on UNUSEDSIGNAL */
    input cond_t                   admit_cond,
    input logic   [           7:0] admit_opcode,
    input logic                    stage_valid,
    input logic                    stage_ready,
    input logic   [     CTX_W-1:0] stage_ctx,
    input logic   [LINE_IDX_W-1:0] stage_line,
    input logic   [    DATA_W-1:0] stage_data,
    input logic                    udp_valid,
    input logic                    check_valid,
    input logic   [           3:0] admit_count
);

  logic [NUM_CTX-1:0] owned;
  logic [NUM_CTX-1:0] staged;
  logic [        4:0] claimed;

  // Track the contexts owned between claim and admission
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned   <= '0;
      staged  <= '0;
      claimed <= '0;
    end else begin
      if (claim) begin
        owned[free_ctx]  <= 1'b1;
        staged[free_ctx] <= 1'b0;
      end
      if (stage_valid && stage_ready) begin
        staged[stage_ctx] <= 1'b1;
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

  // Stage and count image lines for a PUT only, so never for a DELETE
  a_image_put_only :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_opcode != OP_PUT |->
      !staged[admit_ctx] && admit_fields.new_lines == '0);
  a_is_put :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |->
      admit_fields.is_put == (admit_opcode == OP_PUT));

  // Carry a condition on a PUT or DELETE only, with a zero expected version when not conditional
  a_cond_kind :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |->
      admit_cond.is_delete == (PUT_EN && admit_opcode == OP_DELETE));
  a_cond_put_delete :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_cond.conditional |->
      admit_opcode == OP_PUT || admit_opcode == OP_DELETE);
  a_cond_expected :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && !admit_cond.conditional |->
      admit_cond.expected == '0);

  // Answer a mismatch at once only for an odd expected version
  a_mismatch_odd :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && !admit_fields.drop &&
      admit_fields.status == ST_MISMATCH |-> admit_cond.conditional && admit_cond.expected[0]);
  a_odd_answered :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid && !admit_fields.drop &&
      admit_cond.conditional && admit_cond.expected[0] |-> admit_fields.status != ST_OK);

  // Stage nothing and carry no condition in builds without PUT
  if (!PUT_EN) begin : g_no_put
    a_no_stage :
    assert property (@(posedge clk) disable iff (!rst_n) !stage_valid);
    a_no_cond :
    assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> admit_cond == '0);
    a_delete_unsupported :
    assert property (@(posedge clk) disable iff (!rst_n) admit_valid && !admit_fields.drop &&
        admit_opcode == OP_DELETE |-> admit_fields.status == ST_UNSUPPORTED);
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
    .admit_fields (admit.admit),
    .admit_cond   (admit.cond),
    .admit_opcode (admit.reply.opcode),
    .stage_valid  (stage.valid),
    .stage_ready  (stage.ready),
    .stage_ctx    (stage.ctx),
    .stage_line   (stage.line),
    .stage_data   (stage.data),
    .udp_valid    (udp_valid),
    .check_valid  (u_check.d8_valid),
    .admit_count  (4'(u_check.queue_count))
);
