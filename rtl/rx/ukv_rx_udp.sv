// UDP checksum over the receive stream

module ukv_rx_udp
  import ukv_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic              in_first,
    input  logic              in_last,
    input  logic [DATA_W-1:0] in_data,
    input  logic [  BE_W-1:0] in_keep,
    output logic              sum_valid,
    output logic              sum_ok
);

  localparam int unsigned WORDS = DATA_W / 16;
  localparam int unsigned REM_W = 17;
  localparam int unsigned UDP_START = ETH_HDR_BYTES + IP_HDR_BYTES;
  localparam int unsigned PSEUDO_START = ETH_HDR_BYTES + 12;
  localparam int unsigned UDP_LEN_BYTE = UDP_START + 4;
  localparam int unsigned TREE_SUM_W = 22;
  localparam int unsigned ACC_W = 32;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } tag_t;

  logic [     REM_W-1:0]       rem_run;
  logic [     REM_W-1:0]       rem;
  logic [          15:0]       udp_len;

  tag_t                        s2_tag;
  logic [    DATA_W-1:0]       s2_data;
  logic [      BE_W-1:0]       s2_keep;
  logic [     REM_W-1:0]       s2_rem;
  logic [          15:0]       s2_udp_len;
  logic [      BE_W-1:0]       s2_mask;

  tag_t                        s3_tag;
  logic [     WORDS-1:0][15:0] s3_word;

  tag_t                        s6_tag;
  logic [TREE_SUM_W-1:0]       s6_sum;
  logic [     ACC_W-1:0]       acc;
  logic [     ACC_W-1:0]       acc_next;

  logic                        s7_valid;
  logic [     ACC_W-1:0]       s7_sum;
  logic [          16:0]       fold_low;
  logic [          15:0]       fold;

  // Track the bytes of the datagram left at each beat
  assign udp_len = {in_data[8*UDP_LEN_BYTE+:8], in_data[8*(UDP_LEN_BYTE+1)+:8]};

  always_comb begin
    if (in_first) begin
      rem = REM_W'(UDP_START) + REM_W'(udp_len);
    end else if (rem_run > REM_W'(BE_W)) begin
      rem = rem_run - REM_W'(BE_W);
    end else begin
      rem = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      rem_run    <= rem;
      s2_data    <= in_data;
      s2_keep    <= in_keep;
      s2_rem     <= rem;
      s2_udp_len <= udp_len;
    end
  end

  // Mask to the datagram and the pseudo-header addresses
  always_comb begin
    for (int i = 0; i < BE_W; i++) begin
      s2_mask[i] = s2_keep[i] && (REM_W'(i) < s2_rem) && (!s2_tag.first || i >= PSEUDO_START);
    end
  end

  // Put the protocol and length of the pseudo-header in the words of the MAC header
  always_ff @(posedge clk) begin
    for (int w = 0; w < WORDS; w++) begin
      s3_word[w] <= {
        s2_data[16*w+:8] & {8{s2_mask[2*w]}}, s2_data[16*w+8+:8] & {8{s2_mask[2*w+1]}}
      };
    end
    if (s2_tag.first) begin
      s3_word[0] <= 16'(IP_PROTO_UDP);
      s3_word[1] <= s2_udp_len;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_tag <= '0;
      s3_tag <= '0;
    end else begin
      s2_tag <= '{valid: in_valid, first: in_first, last: in_last};
      s3_tag <= s2_tag;
    end
  end

  // Sum each beat
  ukv_sum #(
      .WORDS (WORDS),
      .SIDE_W($bits(tag_t))
  ) u_tree (
      .clk     (clk),
      .rst_n   (rst_n),
      .word    (s3_word),
      .side_in (s3_tag),
      .sum     (s6_sum),
      .side_out(s6_tag)
  );

  // Accumulate the beats of a frame
  assign acc_next = (s6_tag.first ? '0 : acc) + ACC_W'(s6_sum);

  always_ff @(posedge clk) begin
    if (s6_tag.valid) begin
      acc <= acc_next;
    end
    if (s6_tag.valid && s6_tag.last) begin
      s7_sum <= acc_next;
    end
  end

  // Fold the carries back in
  assign fold_low = {1'b0, s7_sum[15:0]} + {1'b0, s7_sum[31:16]};
  assign fold = fold_low[15:0] + 16'(fold_low[16]);

  always_ff @(posedge clk) begin
    if (s7_valid) begin
      sum_ok <= (fold == 16'hFFFF);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s7_valid  <= 1'b0;
      sum_valid <= 1'b0;
    end else begin
      s7_valid  <= s6_tag.valid && s6_tag.last;
      sum_valid <= s7_valid;
    end
  end

endmodule
