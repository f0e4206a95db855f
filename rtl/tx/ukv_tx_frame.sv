// Response frame builder

module ukv_tx_frame
  import ukv_pkg::*;
#(
    parameter int unsigned RING_LINES = 64,
    localparam int unsigned RING_W = $clog2(RING_LINES),
    localparam int unsigned DESC_W = $bits(resp_t) - $bits(fill_t) + REPLY_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              unit_rst_n,
    input  logic [      47:0] engine_mac,
    input  logic [      31:0] engine_ip,
    input  logic [      15:0] engine_port,
    input  logic              desc_valid,
    input  logic [DESC_W-1:0] desc,
    output logic              desc_pop,
    input  logic              sum_valid,
    input  logic [      31:0] sum,
    output logic              sum_pop,
    output logic              ring_free,
    output logic              ring_re,
    output logic [RING_W-1:0] ring_raddr,
    input  logic [DATA_W-1:0] ring_rdata,
    output logic [DATA_W-1:0] mac_tx_tdata,
    output logic [  BE_W-1:0] mac_tx_tkeep,
    output logic              mac_tx_tlast,
    output logic              mac_tx_tvalid,
    input  logic              mac_tx_tready,
    output logic              done_valid,
    output logic [ CTX_W-1:0] done_ctx
);

  localparam int unsigned HDR_BYTES = RESP_VALUE_OFFSET;
  localparam int unsigned SHIFT = RESP_VALUE_OFFSET - OBJ_VALUE_OFFSET;
  localparam int unsigned HEAD_TAIL = BE_W - HDR_BYTES;
  localparam int unsigned TAIL_BYTES = LINE_BYTES - BE_W + SHIFT;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 2);
  localparam logic [15:0] IP_CONST = 16'h4500 + 16'h4000 + {RESP_IP_TTL, IP_PROTO_UDP};

  // Answer fields of resp_t, without the fill request
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    status_e                status;
    logic [VALUE_LEN_W-1:0] value_len;
    logic [VERSION_W-1:0]   version;
  } answer_t;

  typedef struct packed {
    answer_t resp;
    reply_t  reply;
  } desc_t;

  // Fields of a response once its sums are known
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [47:0]            dst_mac;
    logic [47:0]            src_mac;
    logic [31:0]            src_ip;
    logic [31:0]            dst_ip;
    logic [15:0]            src_port;
    logic [15:0]            dst_port;
    logic [7:0]             opcode;
    status_e                status;
    logic [31:0]            request_id;
    logic [VALUE_LEN_W-1:0] value_len;
    logic [7:0]             table_id;
    logic [7:0]             index;
    logic [VERSION_W-1:0]   version;
    logic [15:0]            udp_len;
    logic [15:0]            total_len;
    logic [BEAT_W-1:0]      beats;
    logic [OBJ_LINES_W-1:0] lines;
    logic [LINE_SHIFT:0]    last_bytes;
  } frame_t;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic              last;
    logic [BE_W-1:0]   keep;
    logic [DATA_W-1:0] data;
  } beat_t;

  desc_t                          head;
  logic                           has_value;
  logic                           has_version;
  logic                           advance;
  logic                           take;

  logic                           f1_valid;
  frame_t                         f1;
  logic   [           31:0]       f1_sum;
  logic                           f2_valid;
  frame_t                         f2;
  logic   [            3:0][31:0] f2_udp;
  logic   [            1:0][31:0] f2_ip;
  logic                           f3_valid;
  frame_t                         f3;
  logic   [           31:0]       f3_udp;
  logic   [           31:0]       f3_ip;
  logic   [           15:0]       udp_len;
  logic   [           16:0]       udp_fold_low;
  logic   [           16:0]       ip_fold_low;
  logic                           f4_valid;
  frame_t                         f4;
  logic   [           15:0]       f4_udp_csum;
  logic   [           15:0]       f4_ip_csum;
  logic   [           13:0][15:0] udp_word;
  logic   [           15:0]       udp_fold;
  logic   [           15:0]       ip_fold;

  logic                           cur_valid;
  frame_t                         cur;
  logic   [           15:0]       cur_udp_csum;
  logic   [           15:0]       cur_ip_csum;
  logic   [     BEAT_W-1:0]       beat;
  logic                           emit;
  logic                           out_room;
  logic                           emit_last;
  logic   [  HDR_BYTES-1:0][ 7:0] header;
  logic   [     RING_W-1:0]       ring_rptr;

  logic                           s1_valid;
  logic                           s1_first;
  logic                           s1_last;
  logic                           s1_read;
  logic   [      CTX_W-1:0]       s1_ctx;
  logic   [   LINE_SHIFT:0]       s1_last_bytes;
  logic   [  HDR_BYTES-1:0][ 7:0] s1_header;
  logic   [ TAIL_BYTES-1:0][ 7:0] prev_tail;
  logic   [     DATA_W-1:0]       line;
  beat_t                          s1_beat;

  logic                           out_valid;
  beat_t                          out_head;
  logic   [OUT_COUNT_W-1:0]       out_count;
  logic                           out_pop;

  assign head = desc_t'(desc);

  // Only a GET or MULTI_GET key answered OK carries a value
  assign has_value = ((head.reply.opcode == OP_GET) || (head.reply.opcode == OP_MULTI_GET)) &&
      (head.resp.status == ST_OK) && (head.resp.value_len != '0);

  // Only OK and VERSION_MISMATCH carry a version
  assign has_version = (head.resp.status == ST_OK) || (head.resp.status == ST_MISMATCH);

  // Stall the checksum pipeline only while its last stage waits for the sequencer
  assign advance = !f4_valid || take;
  assign desc_pop = advance && desc_valid && (!has_value || sum_valid);
  assign sum_pop = desc_pop && has_value;

  // Capture the response and the engine addresses together
  always_ff @(posedge clk) begin
    if (advance) begin
      f1.ctx        <= head.resp.ctx;
      f1.dst_mac    <= head.reply.mac;
      f1.src_mac    <= engine_mac;
      f1.src_ip     <= engine_ip;
      f1.dst_ip     <= head.reply.ip;
      f1.src_port   <= engine_port;
      f1.dst_port   <= head.reply.port;
      f1.opcode     <= head.reply.opcode | OP_RESPONSE;
      f1.status     <= head.resp.status;
      f1.request_id <= head.reply.request_id;
      f1.value_len  <= has_value ? head.resp.value_len : '0;
      f1.table_id   <= head.reply.table_id;
      f1.index      <= (head.reply.opcode == OP_MULTI_GET) ? 8'(head.reply.index) : '0;
      f1.version    <= has_version ? head.resp.version : '0;
      f1.udp_len    <= '0;
      f1.total_len  <= '0;
      f1.beats      <= '0;
      f1.lines      <= '0;
      f1.last_bytes <= '0;
      f1_sum        <= has_value ? sum : '0;
    end
  end

  // Derive the lengths and add the header words in groups of four; the UDP length
  // appears twice and the protocol joins the magic as one constant
  assign udp_len = 16'(UDP_HDR_BYTES + KV_HDR_BYTES) + 16'(f1.value_len);
  assign udp_word = {
    f1.src_ip[31:16],
    f1.src_ip[15:0],
    f1.dst_ip[31:16],
    f1.dst_ip[15:0],
    16'(IP_PROTO_UDP) + KV_MAGIC,
    f1.src_port,
    f1.dst_port,
    {f1.opcode, 5'd0, f1.status},
    f1.request_id[31:16],
    f1.request_id[15:0],
    16'(f1.value_len),
    {f1.table_id, f1.index},
    f1.version[31:16],
    f1.version[15:0]
  };

  always_ff @(posedge clk) begin
    if (advance) begin
      f2 <= f1;
      f2.udp_len <= udp_len;
      f2.total_len <= 16'(IP_HDR_BYTES) + udp_len;
      f2.beats <= BEAT_W'((16'(HDR_BYTES + BE_W - 1) + 16'(f1.value_len)) >> LINE_SHIFT);
      f2.lines <= (f1.value_len == '0) ? '0 :
          OBJ_LINES_W'((16'(OBJ_VALUE_OFFSET + LINE_BYTES - 1) + 16'(f1.value_len)) >> LINE_SHIFT);
      f2.last_bytes <= (LINE_SHIFT + 1)'(LINE_SHIFT'(16'(HDR_BYTES - 1) + 16'(f1.value_len))) +
          1'b1;
      for (int g = 0; g < 3; g++) begin
        f2_udp[g] <= (32'(udp_word[4*g]) + 32'(udp_word[4*g+1])) +
            (32'(udp_word[4*g+2]) + 32'(udp_word[4*g+3]));
      end
      f2_udp[3] <= (32'(udp_word[12]) + 32'(udp_word[13])) + (32'({udp_len, 1'b0}) + f1_sum);
      f2_ip[0] <= (32'(IP_CONST) + 32'(16'(IP_HDR_BYTES) + udp_len)) +
          (32'(f1.src_ip[31:16]) + 32'(f1.src_ip[15:0]));
      f2_ip[1] <= 32'(f1.dst_ip[31:16]) + 32'(f1.dst_ip[15:0]);
    end
  end

  // Add the partial sums
  always_ff @(posedge clk) begin
    if (advance) begin
      f3 <= f2;
      f3_udp <= (f2_udp[0] + f2_udp[1]) + (f2_udp[2] + f2_udp[3]);
      f3_ip <= f2_ip[0] + f2_ip[1];
    end
  end

  // Fold the carries and complement; UDP never sends a zero checksum
  assign udp_fold_low = 17'(f3_udp[15:0]) + 17'(f3_udp[31:16]);
  assign udp_fold = udp_fold_low[15:0] + 16'(udp_fold_low[16]);
  assign ip_fold_low = 17'(f3_ip[15:0]) + 17'(f3_ip[31:16]);
  assign ip_fold = ip_fold_low[15:0] + 16'(ip_fold_low[16]);

  always_ff @(posedge clk) begin
    if (advance) begin
      f4 <= f3;
      f4_udp_csum <= (udp_fold == 16'hFFFF) ? 16'hFFFF : ~udp_fold;
      f4_ip_csum <= ~ip_fold;
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
      f4_valid <= 1'b0;
    end else if (advance) begin
      f1_valid <= desc_pop;
      f2_valid <= f1_valid;
      f3_valid <= f2_valid;
      f4_valid <= f3_valid;
    end
  end

  // Send one beat per cycle while the output queue has room. The room is worked out a cycle
  // ahead from the queue count of the next cycle, which keeps the count off the stall path.
  assign emit = cur_valid && out_room;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      out_room <= 1'b1;
    end else begin
      out_room <= 32'(out_count) + 32'(s1_valid) - 32'(out_pop) + 32'(emit) < OUT_DEPTH - 1;
    end
  end

  assign emit_last = (beat + 1'b1 == cur.beats);
  assign take = f4_valid && (!cur_valid || (emit && emit_last));

  always_ff @(posedge clk) begin
    if (take) begin
      cur <= f4;
      cur_udp_csum <= f4_udp_csum;
      cur_ip_csum <= f4_ip_csum;
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      cur_valid <= 1'b0;
      beat      <= '0;
      ring_rptr <= '0;
    end else begin
      if (take) begin
        cur_valid <= 1'b1;
      end else if (emit && emit_last) begin
        cur_valid <= 1'b0;
      end
      if (emit) begin
        beat <= emit_last ? '0 : beat + 1'b1;
      end
      if (ring_re) begin
        ring_rptr <= ring_rptr + 1'b1;
      end
    end
  end

  // Read value line b for beat b
  assign ring_re = emit && (beat < BEAT_W'(cur.lines));
  assign ring_raddr = ring_rptr;
  assign ring_free = ring_re;

  // Lay out the headers
  always_comb begin
    header = {
      cur.version[7:0],
      cur.version[15:8],
      cur.version[23:16],
      cur.version[31:24],
      cur.index,
      cur.table_id,
      8'(cur.value_len),
      7'd0,
      cur.value_len[VALUE_LEN_W-1],
      cur.request_id[7:0],
      cur.request_id[15:8],
      cur.request_id[23:16],
      cur.request_id[31:24],
      5'd0,
      cur.status,
      cur.opcode,
      KV_MAGIC[7:0],
      KV_MAGIC[15:8],
      cur_udp_csum[7:0],
      cur_udp_csum[15:8],
      cur.udp_len[7:0],
      cur.udp_len[15:8],
      cur.dst_port[7:0],
      cur.dst_port[15:8],
      cur.src_port[7:0],
      cur.src_port[15:8],
      cur.dst_ip[7:0],
      cur.dst_ip[15:8],
      cur.dst_ip[23:16],
      cur.dst_ip[31:24],
      cur.src_ip[7:0],
      cur.src_ip[15:8],
      cur.src_ip[23:16],
      cur.src_ip[31:24],
      cur_ip_csum[7:0],
      cur_ip_csum[15:8],
      IP_PROTO_UDP,
      RESP_IP_TTL,
      8'h00,
      8'h40,
      8'h00,
      8'h00,
      cur.total_len[7:0],
      cur.total_len[15:8],
      8'h00,
      8'h45,
      ETHERTYPE_IPV4[7:0],
      ETHERTYPE_IPV4[15:8],
      cur.src_mac[7:0],
      cur.src_mac[15:8],
      cur.src_mac[23:16],
      cur.src_mac[31:24],
      cur.src_mac[39:32],
      cur.src_mac[47:40],
      cur.dst_mac[7:0],
      cur.dst_mac[15:8],
      cur.dst_mac[23:16],
      cur.dst_mac[31:24],
      cur.dst_mac[39:32],
      cur.dst_mac[47:40]
    };
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      s1_first      <= (beat == '0);
      s1_last       <= emit_last;
      s1_read       <= ring_re;
      s1_ctx        <= cur.ctx;
      s1_last_bytes <= cur.last_bytes;
      s1_header     <= header;
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= emit;
    end
  end

  // Shift the value by 18 bytes: beat b holds the tail of line b-1 and the head of line b
  assign line = s1_read ? ring_rdata : '0;

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      prev_tail <= line[DATA_W-1-:8*TAIL_BYTES];
    end
  end

  always_comb begin
    s1_beat.ctx  = s1_ctx;
    s1_beat.last = s1_last;
    if (s1_first) begin
      s1_beat.data = {line[8*OBJ_VALUE_OFFSET+:8*HEAD_TAIL], s1_header};
    end else begin
      s1_beat.data = {line[DATA_W-1-8*SHIFT-:DATA_W-8*SHIFT], prev_tail};
    end
    for (int i = 0; i < BE_W; i++) begin
      s1_beat.keep[i] = !s1_last || ((LINE_SHIFT + 1)'(i) < s1_last_bytes);
      if (!s1_beat.keep[i]) begin
        s1_beat.data[8*i+:8] = 8'h00;
      end
    end
  end

  ukv_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_out (
      .clk       (clk),
      .rst_n     (unit_rst_n),
      .push      (s1_valid),
      .push_data (s1_beat),
      .pop       (out_pop),
      .head_valid(out_valid),
      .head_data (out_head),
      .count     (out_count)
  );

  // Drive the MAC stream from the queue head
  assign mac_tx_tvalid = out_valid && rst_n;
  assign mac_tx_tdata = out_head.data;
  assign mac_tx_tkeep = out_head.keep;
  // Qualify tlast, because the queue RAM holds no reset value
  assign mac_tx_tlast = rst_n && out_valid && out_head.last;

  // Pop without rst_n, which keeps the reset tree off the queue. A beat popped in reset is lost,
  // because the copy of rst_n resets the queue in the last cycle of reset.
  assign out_pop = out_valid && mac_tx_tready;

  // Release the context after its last beat
  always_ff @(posedge clk) begin
    if (out_pop && out_head.last) begin
      done_ctx <= out_head.ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= out_pop && out_head.last;
    end
  end

endmodule
