// PUT image staging

module ukv_rx_stage
  import ukv_pkg::*;
#(
    parameter int unsigned BEAT_W = 11,
    parameter int unsigned SEQ_W  = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         port_rst_n,
    input  logic                         in_valid,
    input  logic                         accept,
    input  logic                         in_first,
    input  logic                         in_last,
    input  logic            [BEAT_W-1:0] in_beat,
    input  logic            [ CTX_W-1:0] in_ctx,
    input  logic            [DATA_W-1:0] in_data,
    output logic                         room,
    output logic            [ SEQ_W-1:0] gen_seq,
    output logic            [ SEQ_W-1:0] done_seq,
           ukv_bufwr_if.src              stage
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned DEST_W = CTX_W + LINE_IDX_W;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 2);
  localparam int unsigned OCC_W = COUNT_W + 2;
  localparam int unsigned REM_W = 17;
  localparam int unsigned ROTATE = FRAME_VALUE_OFFSET - OBJ_VALUE_OFFSET;
  localparam int unsigned TAIL_BYTES = LINE_BYTES - ROTATE;
  localparam int unsigned OPCODE_BYTE = FRAME_KV_OFFSET + 2;
  localparam int unsigned KEY_LEN_BYTE = FRAME_KV_OFFSET + 8;
  localparam int unsigned VALUE_LEN_BYTE = FRAME_KV_OFFSET + 10;

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [LINE_IDX_W-1:0] line;
    logic [DATA_W-1:0]     data;
  } line_t;

  logic                         enable;
  logic  [OBJ_LINES_W-1:0]      lines;
  logic  [      REM_W-1:0]      obj_rem;
  logic  [      REM_W-1:0]      obj_rem_next;
  logic  [            7:0]      key_len;
  logic  [           15:0]      value_len;
  logic  [ TAIL_BYTES-1:0][7:0] prev_tail;

  logic  [           15:0]      in_value_len;
  logic  [     BEAT_W-1:0]      line_idx;
  logic                         make_line;
  logic                         make_extra;
  logic  [     DATA_W-1:0]      rotated;
  logic  [     DATA_W-1:0]      line_data;
  logic  [     DATA_W-1:0]      extra_data;

  logic                         line_valid;
  line_t                        line_q;
  logic                         extra_valid;
  line_t                        extra_q;

  logic                         push;
  line_t                        push_line;
  logic                         pop;
  logic  [      PTR_W-1:0]      wr_ptr;
  logic  [      PTR_W-1:0]      rd_ptr;
  logic  [     DATA_W-1:0]      fifo_data      [DEPTH];
  logic  [     DEST_W-1:0]      fifo_dest      [DEPTH];
  logic  [    COUNT_W-1:0]      fifo_count;
  logic  [    COUNT_W-1:0]      count_next;
  logic                         extra_next;
  logic  [      OCC_W-1:0]      occupancy_next;

  // Thermometer mask of the bytes below a count
  function automatic logic [DATA_W-1:0] below(input logic [REM_W-1:0] count);
    logic [DATA_W-1:0] mask;
    for (int i = 0; i < BE_W; i++) begin
      mask[8*i+:8] = (REM_W'(i) < count) ? 8'hFF : 8'h00;
    end
    return mask;
  endfunction

  assign in_value_len = {in_data[8*VALUE_LEN_BYTE+:8], in_data[8*(VALUE_LEN_BYTE+1)+:8]};
  assign line_idx = in_beat - 1'b1;
  assign obj_rem_next = (obj_rem > REM_W'(LINE_BYTES)) ? obj_rem - REM_W'(LINE_BYTES) : '0;

  // Line l of the image is the frame bytes 64l+50 to 64l+113
  always_comb begin
    rotated   = {in_data[8*(BE_W-TAIL_BYTES)-1:0], prev_tail};
    line_data = rotated;
    if (line_idx == '0) begin
      line_data[63:0] = {value_len[15:8], value_len[7:0], 8'h01, key_len, 32'h0};
      for (int i = 0; i < KEY_BYTES; i++) begin
        if (8'(i) >= key_len) begin
          line_data[8*(OBJ_KEY_OFFSET+i)+:8] = 8'h00;
        end
      end
    end
    line_data  = line_data & below(obj_rem);
    extra_data = DATA_W'(in_data[DATA_W-1-:8*TAIL_BYTES]) & below(obj_rem_next);
  end

  // Write a line per beat after the first, and one more after the last beat if the
  // image runs past it
  assign make_line  = in_valid && !in_first && enable && (line_idx < BEAT_W'(lines));
  assign make_extra = in_valid && !in_first && in_last && enable && (in_beat < BEAT_W'(lines));

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prev_tail <= in_data[DATA_W-1-:8*TAIL_BYTES];
      if (in_first) begin
        key_len <= in_data[8*KEY_LEN_BYTE+:8];
        value_len <= in_value_len;
        lines     <= OBJ_LINES_W'((in_value_len + 16'(OBJ_VALUE_OFFSET + LINE_BYTES - 1)) >>
                                  LINE_SHIFT);
        obj_rem <= REM_W'(OBJ_VALUE_OFFSET) + REM_W'(in_value_len);
      end else begin
        obj_rem <= obj_rem_next;
      end
    end
    if (make_line) begin
      line_q <= '{ctx: in_ctx, line: line_idx[LINE_IDX_W-1:0], data: line_data};
    end
    if (make_extra) begin
      extra_q <= '{ctx: in_ctx, line: in_beat[LINE_IDX_W-1:0], data: extra_data};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable      <= 1'b0;
      line_valid  <= 1'b0;
      extra_valid <= 1'b0;
      gen_seq     <= '0;
      done_seq    <= '0;
    end else begin
      if (in_valid && in_first) begin
        enable <= (in_data[8*OPCODE_BYTE+:8] == OP_PUT) && (in_value_len <= 16'(VALUE_MAX_BYTES));
      end
      line_valid <= make_line;
      if (make_extra) begin
        extra_valid <= 1'b1;
      end else if (push && !line_valid) begin
        extra_valid <= 1'b0;
      end
      gen_seq <= gen_seq + SEQ_W'(make_line) + SEQ_W'(make_extra);
      if (stage.valid && stage.ready) begin
        done_seq <= done_seq + 1'b1;
      end
    end
  end

  // Send the beat line first, the extra line in the next free cycle
  assign push = line_valid || extra_valid;
  assign push_line = line_valid ? line_q : extra_q;
  assign pop = (fifo_count != '0) && stage.ready;

  // Read the head straight from the queue registers, so that the port ready moves only the
  // read pointer and the count
  always_ff @(posedge clk) begin
    if (push) begin
      fifo_data[wr_ptr] <= push_line.data;
      fifo_dest[wr_ptr] <= {push_line.ctx, push_line.line};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      fifo_count <= '0;
    end else begin
      wr_ptr     <= wr_ptr + PTR_W'(push);
      rd_ptr     <= rd_ptr + PTR_W'(pop);
      fifo_count <= count_next;
    end
  end

  assign count_next = fifo_count + COUNT_W'(push) - COUNT_W'(pop);

  assign stage.valid = port_rst_n && fifo_count != '0;
  assign {stage.ctx, stage.line} = fifo_dest[rd_ptr];
  assign stage.data = fifo_data[rd_ptr];

  // Leave room for the two lines a beat can add, counted a cycle ahead so that the MAC ready
  // starts at a register
  assign extra_next = make_extra || (extra_valid && !(push && !line_valid));
  assign occupancy_next = OCC_W'(count_next) + OCC_W'(make_line) + OCC_W'(extra_next) +
      (accept ? OCC_W'(2) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room <= 1'b1;
    end else begin
      room <= (occupancy_next + OCC_W'(2)) <= OCC_W'(DEPTH);
    end
  end

endmodule
