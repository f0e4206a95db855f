// DELETE slot search

module ukv_val_search
  import ukv_pkg::*;
(
    input  logic                              clk,
    input  lock_hold_t [  NUM_LOCK_SLOTS-1:0] hold,
    input  logic       [           CTX_W-1:0] p3_ctx,
    input  slot_t      [SLOTS_PER_BUCKET-1:0] p4_slots,
    input  logic                              p5_line_valid,
    input  logic                              p5_locked,
    input  rd_kind_e                          p5_kind,
    output logic                              p5_bucket_locked,
    output logic                              p7_hold_found,
    output logic       [      SLOT_IDX_W-1:0] p7_hold_slot
);

  logic [  NUM_LOCK_SLOTS-1:0] p3_hold_hit;
  logic [     LINE_ADDR_W-1:0] p3_hold_line;
  logic                        p4_hold_valid;
  logic [     LINE_ADDR_W-1:0] p4_hold_line;
  logic [SLOTS_PER_BUCKET-1:0] p4_hold_match;
  logic [SLOTS_PER_BUCKET-1:0] p5_hold_match;
  logic [SLOTS_PER_BUCKET-1:0] p6_hold_match;
  logic [      SLOT_IDX_W-1:0] p6_hold_slot;

  // Select the line address of the lock the context holds
  // The address comes from the lock's own record, never from the stored candidate, because host
  // software may have linked another object into the candidate's slot since it was read.
  always_comb begin
    p3_hold_line = '0;
    for (int slot = 0; slot < NUM_LOCK_SLOTS; slot++) begin
      p3_hold_hit[slot] = hold[slot].valid && (hold[slot].ctx == p3_ctx);
      p3_hold_line = p3_hold_line | ({LINE_ADDR_W{p3_hold_hit[slot]}} & hold[slot].line_addr);
    end
  end

  always_ff @(posedge clk) begin
    p4_hold_valid <= |p3_hold_hit;
    p4_hold_line  <= p3_hold_line;
  end

  // Compare the line address of every slot
  always_comb begin
    for (int slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
      p4_hold_match[slot] = p4_hold_valid && (p4_slots[slot].line_addr == p4_hold_line);
    end
  end

  // Search only a line that came with its done
  // ukv_rd sends a one-line read's line with its done, and the checker holds it to that.
  always_ff @(posedge clk) begin
    p5_hold_match <= p4_hold_match;
    p6_hold_match <= (p5_bucket_locked && p5_line_valid) ? p5_hold_match : '0;
  end

  assign p5_bucket_locked = p5_locked && (p5_kind == RD_BUCKET);

  // Pick the lowest matching slot
  always_comb begin
    p6_hold_slot = '0;
    for (int slot = SLOTS_PER_BUCKET - 1; slot >= 0; slot--) begin
      if (p6_hold_match[slot]) begin
        p6_hold_slot = SLOT_IDX_W'(slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    p7_hold_found <= |p6_hold_match;
    p7_hold_slot  <= p6_hold_slot;
  end

endmodule
