// Write engine image read checks

module ukv_wr_image_chk
  import ukv_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          linebuf_push,
    input logic [$clog2(REGION_LINES):0] linebuf_count,
    input logic                          rd_req_valid,
    input logic                          rd_req_ready,
    input logic [             CTX_W-1:0] rd_req_ctx,
    input logic [        LINE_IDX_W-1:0] rd_req_line,
    input logic                          active,
    input logic                          beat_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Keep the line buffer within its depth
  a_linebuf_room :
  assert property (linebuf_push |-> linebuf_count < ($clog2(REGION_LINES) + 1)'(REGION_LINES));

  // Hold read requests until taken
  a_rd_hold :
  assert property (rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_ctx
  ) && $stable(
      rd_req_line
  ));

  // Read and offer lines only for a command with an image
  a_rd_active :
  assert property (rd_req_valid |-> active);
  a_beat_active :
  assert property (beat_valid |-> active);

endmodule

bind ukv_wr_image ukv_wr_image_chk u_wr_image_chk (
    .clk          (clk),
    .rst_n        (rst_n && port_rst_n),
    .linebuf_push (image_rd.rsp_valid),
    .linebuf_count(linebuf_count),
    .rd_req_valid (image_rd.req_valid),
    .rd_req_ready (image_rd.req_ready),
    .rd_req_ctx   (image_rd.req_ctx),
    .rd_req_line  (image_rd.req_line),
    .active       (active),
    .beat_valid   (beat_valid)
);
