// Write engine image reads and value beats

module ukv_wr_image
  import ukv_pkg::*;
#(
    localparam int unsigned LINE_CNT_W = $clog2(OBJ_MAX_LINES) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,

    // Command taken
    input logic                   start,
    input logic [LINE_ADDR_W-1:0] start_line_addr,
    input logic [ LINE_CNT_W-1:0] start_lines,
    input logic [      CTX_W-1:0] ctx,
    input logic                   active,

    // Next value beat
    input  logic              take,
    output logic              beat_valid,
    output logic              beat_sop,
    output logic              beat_eop,
    output logic              beat_last,
    output logic [ADDR_W-1:0] beat_addr,
    output logic [       9:0] beat_len_dw,
    output logic [DATA_W-1:0] beat_data,
    output logic [  BE_W-1:0] beat_be,

    ukv_bufrd_if.src image_rd
);

  localparam int unsigned BUF_DEPTH = REGION_LINES;
  localparam int unsigned BLOCK_LINES = 4;
  localparam int unsigned DW_PER_LINE = LINE_BYTES / 4;
  localparam logic [BE_W-1:0] FIRST_LINE_BE = {{(BE_W - 4) {1'b1}}, 4'h0};

  // Image lines read ahead of the TLP builder
  logic                       linebuf_valid;
  logic [         DATA_W-1:0] linebuf_data;
  logic                       linebuf_pop;
  logic [$clog2(BUF_DEPTH):0] linebuf_count;

  ukv_fifo #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_linebuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (image_rd.rsp_valid),
      .push_data (image_rd.rsp_data),
      .pop       (linebuf_pop),
      .head_valid(linebuf_valid),
      .head_data (linebuf_data),
      .count     (linebuf_count)
  );

  // Read requests, limited to the room in the line buffer
  logic [LINE_CNT_W-1:0] cur_lines;
  logic [LINE_CNT_W-1:0] rd_line;
  logic [LINE_CNT_W-1:0] reserved;
  logic                  rd_accept;

  assign image_rd.req_valid = port_rst_n && active && (rd_line < cur_lines) &&
      (reserved < LINE_CNT_W'(BUF_DEPTH));
  assign image_rd.req_ctx = ctx;
  assign image_rd.req_line = rd_line[LINE_IDX_W-1:0];
  assign rd_accept = image_rd.req_valid && image_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + LINE_CNT_W'(rd_accept) - LINE_CNT_W'(linebuf_pop);
    end
  end

  // Split the image at 256-byte boundaries
  logic [LINE_ADDR_W-1:0] chunk_line_addr;
  logic [ LINE_CNT_W-1:0] tx_line;
  logic [ LINE_CNT_W-1:0] chunk_left;
  logic [ LINE_CNT_W-1:0] chunk_lines;
  logic [ LINE_CNT_W-1:0] lines_left;
  logic [ LINE_CNT_W-1:0] block_left;
  logic [ LINE_CNT_W-1:0] chunk_left_next;
  logic                   first_line;

  assign lines_left = cur_lines - tx_line;
  assign block_left = LINE_CNT_W'(BLOCK_LINES) - LINE_CNT_W'(chunk_line_addr[1:0]);
  assign chunk_lines = (lines_left < block_left) ? lines_left : block_left;
  assign chunk_left_next = (chunk_left == '0) ? chunk_lines - 1'b1 : chunk_left - 1'b1;
  assign first_line = (tx_line == '0);
  assign linebuf_pop = active && take && linebuf_valid;

  // Object bytes 4 onward, the version word is left to the release
  assign beat_valid = active && linebuf_valid;
  assign beat_sop = (chunk_left == '0);
  assign beat_eop = (chunk_left_next == '0);
  assign beat_last = (tx_line + 1'b1 == cur_lines);
  assign beat_addr = ADDR_W'({chunk_line_addr, LINE_SHIFT'(0)}) |
      (first_line ? ADDR_W'(OBJ_KEY_LEN_OFFSET) : '0);
  assign beat_len_dw = 10'(chunk_lines * DW_PER_LINE) - (first_line ? 10'd1 : 10'd0);
  assign beat_data = linebuf_data;
  assign beat_be = first_line ? FIRST_LINE_BE : '1;

  // Step through the lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_line_addr <= '0;
      cur_lines       <= '0;
      rd_line         <= '0;
      tx_line         <= '0;
      chunk_left      <= '0;
    end else if (start) begin
      chunk_line_addr <= start_line_addr;
      cur_lines       <= start_lines;
      rd_line         <= '0;
      tx_line         <= '0;
      chunk_left      <= '0;
    end else begin
      if (rd_accept) begin
        rd_line <= rd_line + 1'b1;
      end
      if (linebuf_pop) begin
        chunk_line_addr <= chunk_line_addr + 1'b1;
        tx_line         <= tx_line + 1'b1;
        chunk_left      <= chunk_left_next;
      end
    end
  end

endmodule
