// Conflict table storage

module ukv_ctx_conflict
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read in S0, entry valid in S1
    input  logic                    read_valid,
    input  logic   [CONFLICT_W-1:0] read_index,
    output entry_t                  read_entry,

    // Write in S3
    input logic                    write_valid,
    input logic   [CONFLICT_W-1:0] write_index,
    input entry_t                  write_entry,

    output logic [NUM_CONFLICT-1:0] owned,
    output logic [NUM_CONFLICT-1:0] handoff,
    output logic [NUM_CONFLICT-1:0] chain
);

  entry_flags_t flags_q;
  logic [ENTRY_FIELDS_W-1:0] fields_rdata;

  // Keep owner, hash and chain ends in a register file
  ukv_ram_1r1w #(
      .DEPTH(NUM_CONFLICT),
      .WIDTH(ENTRY_FIELDS_W)
  ) u_fields (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_index),
      .wdata(write_entry.fields),
      .re   (read_valid),
      .raddr(read_index),
      .rdata(fields_rdata)
  );

  // Keep the flags in flops so that reset clears them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned   <= '0;
      handoff <= '0;
      chain   <= '0;
      flags_q <= '0;
    end else begin
      if (read_valid) begin
        flags_q <= '{
            owned: owned[read_index],
            handoff: handoff[read_index],
            chain: chain[read_index]
        };
      end
      if (write_valid) begin
        owned[write_index]   <= write_entry.flags.owned;
        handoff[write_index] <= write_entry.flags.handoff;
        chain[write_index]   <= write_entry.flags.chain;
      end
    end
  end

  assign read_entry = '{flags: flags_q, fields: entry_fields_t'(fields_rdata)};

endmodule
