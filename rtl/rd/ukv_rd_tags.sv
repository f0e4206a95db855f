// Read tag slot table

module ukv_rd_tags
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free-slot candidate
    output logic                   pick_valid,
    output logic [READ_SLOT_W-1:0] pick_slot,
    output logic [            1:0] pick_gen_bits,

    // Allocation
    input logic                   alloc_valid,
    input logic [READ_SLOT_W-1:0] alloc_slot,
    input logic [      CTX_W-1:0] alloc_ctx,
    input logic                   alloc_first,
    input logic [ LINE_IDX_W-1:0] alloc_end_line,
    input logic [ LINE_IDX_W-1:0] alloc_start_line,
    input logic                   alloc_to_buffer,
    input logic                   alloc_dword,
    input logic [            6:0] alloc_low_addr,

    // Request taken on the PCIe transmit stream
    input  logic                   sent_valid,
    input  logic [READ_SLOT_W-1:0] sent_slot,
    input  logic [            1:0] sent_gen_bits,
    output logic                   sent_accept,

    // Completion lookup
    input  logic [READ_SLOT_W-1:0] cpl_slot,
    output logic                   cpl_pending,
    output logic [            1:0] cpl_gen_bits,
    output logic [      CTX_W-1:0] cpl_ctx,
    output logic                   cpl_first,
    output logic [ LINE_IDX_W-1:0] cpl_end_line,
    output logic [ LINE_IDX_W-1:0] cpl_next_line,
    output logic                   cpl_to_buffer,
    output logic                   cpl_dword,
    output logic [            6:0] cpl_low_addr,

    // Completion piece taken, more to come
    input logic                   advance_valid,
    input logic [READ_SLOT_W-1:0] advance_slot,
    input logic [ LINE_IDX_W-1:0] advance_next_line,
    input logic [            6:0] advance_low_addr,

    // Sweep lookup
    input  logic [READ_SLOT_W-1:0] sweep_slot,
    output logic                   sweep_pending,
    output logic                   sweep_sent,
    output logic                   sweep_quarantined,
    output logic [            1:0] sweep_gen_bits,
    output logic [      CTX_W-1:0] sweep_ctx,
    output logic                   sweep_first,

    // Slot endings
    input logic                   end_valid,
    input logic [READ_SLOT_W-1:0] end_slot,
    input logic                   end_malformed,
    input logic                   timeout_valid,
    input logic [READ_SLOT_W-1:0] timeout_slot,
    input logic                   release_valid,
    input logic [READ_SLOT_W-1:0] release_slot
);

  typedef enum logic [1:0] {
    SLOT_FREE       = 2'd0,
    SLOT_PENDING    = 2'd1,
    SLOT_QUARANTINE = 2'd2
  } slot_state_e;

  slot_state_e [NUM_READ_SLOTS-1:0] state;
  logic        [NUM_READ_SLOTS-1:0] generation;
  logic        [NUM_READ_SLOTS-1:0] sent;
  logic        [         CTX_W-1:0] slot_ctx       [NUM_READ_SLOTS];
  logic        [NUM_READ_SLOTS-1:0] slot_first;
  logic        [    LINE_IDX_W-1:0] slot_end       [NUM_READ_SLOTS];
  logic        [    LINE_IDX_W-1:0] slot_next      [NUM_READ_SLOTS];
  logic        [NUM_READ_SLOTS-1:0] slot_to_buffer;
  logic        [NUM_READ_SLOTS-1:0] slot_dword;
  logic        [               6:0] slot_low       [NUM_READ_SLOTS];
  logic        [NUM_READ_SLOTS-1:0] free_map;

  function automatic logic [1:0] gen_bits(input logic gen);
    return gen ? TAG_READ_GEN1 : TAG_READ_GEN0;
  endfunction

  // Update slot states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= {NUM_READ_SLOTS{SLOT_FREE}};
      generation <= '0;
    end else begin
      if (alloc_valid) begin
        state[alloc_slot] <= SLOT_PENDING;
      end
      if (end_valid && !end_malformed) begin
        state[end_slot] <= SLOT_FREE;
      end
      if (end_valid && end_malformed) begin
        state[end_slot]      <= SLOT_QUARANTINE;
        generation[end_slot] <= !generation[end_slot];
      end
      if (timeout_valid) begin
        state[timeout_slot]      <= SLOT_QUARANTINE;
        generation[timeout_slot] <= !generation[timeout_slot];
      end
      if (release_valid) begin
        state[release_slot] <= SLOT_FREE;
      end
    end
  end

  // Start the timeout clock only once the request has left. A notice that matches no pending
  // request of its slot is ignored.
  assign sent_accept = sent_valid && (state[sent_slot] == SLOT_PENDING) && (gen_bits(
      generation[sent_slot]
  ) == sent_gen_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else begin
      if (sent_accept) begin
        sent[sent_slot] <= 1'b1;
      end
      if (alloc_valid) begin
        sent[alloc_slot] <= 1'b0;
      end
    end
  end

  // Record the owner of each slot
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      slot_ctx[alloc_slot]       <= alloc_ctx;
      slot_first[alloc_slot]     <= alloc_first;
      slot_end[alloc_slot]       <= alloc_end_line;
      slot_to_buffer[alloc_slot] <= alloc_to_buffer;
      slot_dword[alloc_slot]     <= alloc_dword;
    end
  end

  // Track the next byte expected
  always_ff @(posedge clk) begin
    if (advance_valid) begin
      slot_next[advance_slot] <= advance_next_line;
      slot_low[advance_slot]  <= advance_low_addr;
    end
    if (alloc_valid) begin
      slot_next[alloc_slot] <= alloc_start_line;
      slot_low[alloc_slot]  <= alloc_low_addr;
    end
  end

  // Pick a free slot
  always_comb begin
    for (int slot = 0; slot < NUM_READ_SLOTS; slot++) begin
      free_map[slot] = (state[slot] == SLOT_FREE);
    end
  end

  ukv_rd_pick #(
      .WIDTH(NUM_READ_SLOTS)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (free_map),
      .take      (alloc_valid),
      .pick_valid(pick_valid),
      .pick_index(pick_slot)
  );

  assign pick_gen_bits     = gen_bits(generation[pick_slot]);

  // Look up for completions
  assign cpl_pending       = (state[cpl_slot] == SLOT_PENDING);
  assign cpl_gen_bits      = gen_bits(generation[cpl_slot]);
  assign cpl_ctx           = slot_ctx[cpl_slot];
  assign cpl_first         = slot_first[cpl_slot];
  assign cpl_end_line      = slot_end[cpl_slot];
  assign cpl_next_line     = slot_next[cpl_slot];
  assign cpl_to_buffer     = slot_to_buffer[cpl_slot];
  assign cpl_dword         = slot_dword[cpl_slot];
  assign cpl_low_addr      = slot_low[cpl_slot];

  // Look up for the sweep
  assign sweep_pending     = (state[sweep_slot] == SLOT_PENDING);
  assign sweep_sent        = sent[sweep_slot];
  assign sweep_quarantined = (state[sweep_slot] == SLOT_QUARANTINE);
  assign sweep_gen_bits    = gen_bits(generation[sweep_slot]);
  assign sweep_ctx         = slot_ctx[sweep_slot];
  assign sweep_first       = slot_first[sweep_slot];

endmodule
