// PUT image staging assertions

module ukv_rx_stage_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       make_extra,
    input logic       extra_valid,
    input logic       line_valid,
    input logic [4:0] stage_count
);

  // Never overwrite a pending extra line, never overfill the queue
  a_extra_free :
  assert property (@(posedge clk) disable iff (!rst_n) make_extra |-> !extra_valid || !line_valid);
  a_stage_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) stage_count <= 5'd8);

endmodule

bind ukv_rx_stage ukv_rx_stage_chk u_rx_stage_chk (
    .clk        (clk),
    .rst_n      (rst_n && port_rst_n),
    .make_extra (make_extra),
    .extra_valid(extra_valid),
    .line_valid (line_valid),
    .stage_count(5'(fifo_count))
);
