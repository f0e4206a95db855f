// Transmit sequencer checks

module ukv_txq_seq_chk #(
    localparam int unsigned BEAT_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              cur_valid,
    input logic [BEAT_W-1:0] cur_beat,
    input logic [BEAT_W-1:0] cur_last,
    input logic              cur_at_last
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Match the early last-beat flag to the beat count
  a_at_last :
  assert property (cur_at_last == (cur_beat == cur_last));

  // Never count past the last beat
  a_beat_range :
  assert property (cur_valid |-> cur_beat <= cur_last);

endmodule

bind ukv_txq_seq ukv_txq_seq_chk u_txq_seq_chk (
    .clk        (clk),
    .rst_n      (rst_n && port_rst_n),
    .cur_valid  (cur_q),
    .cur_beat   (cur_beat_q),
    .cur_last   (cur_last_q),
    .cur_at_last(cur_at_last_q)
);
