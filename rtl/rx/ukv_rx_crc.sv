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

  // Contribution of the initial value and the final inversion
  localparam logic [HASH_W-1:0] CRC_CONST = crc_bits('1, '0) ^ '1;

  logic [CHUNKS-1:0][HASH_W-1:0] partial;

  // Hash each chunk alone, as the code is linear in the data
  always_ff @(posedge clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      partial[c] <= crc_bits('0, key_rec & (KEY_REC_W'({CHUNK_W{1'b1}}) << (c * CHUNK_W)));
    end
  end

  // Combine the chunks
  always_ff @(posedge clk) begin
    hash <= CRC_CONST ^ partial[0] ^ partial[1] ^ partial[2];
  end


endmodule
