// Pipelined CRC-32C key hash

module ukv_rx_crc
  import ukv_pkg::*;
(
    input  logic                 clk,
    input  logic [KEY_REC_W-1:0] key_rec,
    output logic [   HASH_W-1:0] hash
);

  localparam logic [HASH_W-1:0] POLY = 32'h82F6_3B78;
  localparam int unsigned CHUNKS = 3;
  localparam int unsigned CHUNK_W = KEY_REC_W / CHUNKS;

  typedef logic [HASH_W-1:0][KEY_REC_W-1:0] mask_t;

  // Shift bits in least significant first, reflected polynomial
  function automatic logic [HASH_W-1:0] crc_bits(input logic [HASH_W-1:0] state,
                                                 input logic [KEY_REC_W-1:0] data);
    logic [HASH_W-1:0] crc;
    crc = state;
    for (int i = 0; i < KEY_REC_W; i++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ data[i]) ? POLY : '0);
    end
    return crc;
  endfunction

  // Input bits that feed each hash bit, evaluated at elaboration
  function automatic mask_t crc_masks();
    mask_t masks;
    logic [HASH_W-1:0] column;
    for (int i = 0; i < KEY_REC_W; i++) begin
      column = crc_bits('0, KEY_REC_W'(1) << i);
      for (int j = 0; j < HASH_W; j++) begin
        masks[j][i] = column[j];
      end
    end
    return masks;
  endfunction

  localparam mask_t MASKS = crc_masks();

  // Contribution of the initial value and the final inversion
  localparam logic [HASH_W-1:0] CRC_CONST = crc_bits('1, '0) ^ '1;

  logic [CHUNKS-1:0][HASH_W-1:0] partial;

  // Reduce each chunk with an XOR tree per hash bit
  always_ff @(posedge clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      for (int j = 0; j < HASH_W; j++) begin
        partial[c][j] <= ^(key_rec[c*CHUNK_W+:CHUNK_W] & MASKS[j][c*CHUNK_W+:CHUNK_W]);
      end
    end
  end

  // Combine the chunks
  always_ff @(posedge clk) begin
    hash <= CRC_CONST ^ partial[0] ^ partial[1] ^ partial[2];
  end

endmodule
