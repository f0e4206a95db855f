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
    input logic [    TABLE_W-1:0] alloc_table,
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
    output logic                   sweep_malformed,
    output logic                   sweep_restamp,
    output logic [            1:0] sweep_gen_bits,
    output logic [      CTX_W-1:0] sweep_ctx,
    output logic                   sweep_first,
    output logic [    TABLE_W-1:0] sweep_table,

    // Slot endings
    input  logic                   end_valid,
    input  logic [READ_SLOT_W-1:0] end_slot,
    input  logic                   end_malformed,
    input  logic                   end_stamped,
    output logic [    TABLE_W-1:0] end_table,
    input  logic                   timeout_valid,
    input  logic [READ_SLOT_W-1:0] timeout_slot,
    input  logic                   release_valid,
    input  logic [READ_SLOT_W-1:0] release_slot,

    // Quarantine stamps written by the sweep
    input logic                   restamp_valid,
    input logic [READ_SLOT_W-1:0] restamp_slot
);

  typedef enum logic [1:0] {
    SLOT_FREE       = 2'd0,
    SLOT_PENDING    = 2'd1,
    SLOT_QUARANTINE = 2'd2,
    SLOT_MALFORMED  = 2'd3
  } slot_state_e;

  slot_state_e [NUM_READ_SLOTS-1:0] state;
  logic        [NUM_READ_SLOTS-1:0] generation;
  logic        [NUM_READ_SLOTS-1:0] sent;
  logic        [         CTX_W-1:0] slot_ctx         [NUM_READ_SLOTS];
  logic        [       TABLE_W-1:0] slot_table       [NUM_READ_SLOTS];
  logic        [NUM_READ_SLOTS-1:0] slot_first;
  logic        [    LINE_IDX_W-1:0] slot_end         [NUM_READ_SLOTS];
  logic        [    LINE_IDX_W-1:0] slot_next        [NUM_READ_SLOTS];
  logic        [NUM_READ_SLOTS-1:0] slot_to_buffer;
  logic        [NUM_READ_SLOTS-1:0] slot_dword;
  logic        [               6:0] slot_low         [NUM_READ_SLOTS];
  logic        [NUM_READ_SLOTS-1:0] free_map;
  logic        [NUM_READ_SLOTS-1:0] restamp;
  slot_state_e                      sweep_state;

  // Fields of the slot allocated in the previous cycle
  logic                             write_valid;
  logic        [   READ_SLOT_W-1:0] write_slot;
  logic        [         CTX_W-1:0] write_ctx;
  logic        [       TABLE_W-1:0] write_table;
  logic                             write_first;
  logic        [    LINE_IDX_W-1:0] write_end_line;
  logic        [    LINE_IDX_W-1:0] write_start_line;
  logic                             write_to_buffer;
  logic                             write_dword;
  logic        [               6:0] write_low_addr;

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
        state[end_slot]      <= SLOT_MALFORMED;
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

  // Hold a malformed slot until its quarantine stamp is written. A send notice can take the
  // stamp port in the cycle of the completion, and the sweep then writes the stamp on its
  // next visit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restamp <= '0;
    end else begin
      if (end_valid && end_malformed && !end_stamped) begin
        restamp[end_slot] <= 1'b1;
      end
      if (restamp_valid) begin
        restamp[restamp_slot] <= 1'b0;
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

  // Write a new slot's fields one cycle after its allocation, so that the issue stage drives
  // one register each rather than every slot. Nothing reads the fields of a slot that early,
  // because its request has not been sent.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    write_slot       <= alloc_slot;
    write_ctx        <= alloc_ctx;
    write_table      <= alloc_table;
    write_first      <= alloc_first;
    write_end_line   <= alloc_end_line;
    write_start_line <= alloc_start_line;
    write_to_buffer  <= alloc_to_buffer;
    write_dword      <= alloc_dword;
    write_low_addr   <= alloc_low_addr;
  end

  // Record the owner of each slot
  always_ff @(posedge clk) begin
    if (write_valid) begin
      slot_ctx[write_slot]       <= write_ctx;
      slot_table[write_slot]     <= write_table;
      slot_first[write_slot]     <= write_first;
      slot_end[write_slot]       <= write_end_line;
      slot_to_buffer[write_slot] <= write_to_buffer;
      slot_dword[write_slot]     <= write_dword;
    end
  end

  // Track the next byte expected
  always_ff @(posedge clk) begin
    if (advance_valid) begin
      slot_next[advance_slot] <= advance_next_line;
      slot_low[advance_slot]  <= advance_low_addr;
    end
    if (write_valid) begin
      slot_next[write_slot] <= write_start_line;
      slot_low[write_slot]  <= write_low_addr;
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
  assign sweep_state       = state[sweep_slot];
  assign sweep_pending     = (sweep_state == SLOT_PENDING);
  assign sweep_sent        = sent[sweep_slot];
  assign sweep_quarantined = (sweep_state == SLOT_QUARANTINE) || (sweep_state == SLOT_MALFORMED);
  assign sweep_malformed   = (sweep_state == SLOT_MALFORMED);
  assign sweep_restamp     = restamp[sweep_slot];
  assign sweep_gen_bits    = gen_bits(generation[sweep_slot]);
  assign sweep_ctx         = slot_ctx[sweep_slot];
  assign sweep_first       = slot_first[sweep_slot];
  assign sweep_table       = slot_table[sweep_slot];

  // Look up the table of an ending slot
  assign end_table         = slot_table[end_slot];

endmodule
