// Completion placement and validator channel

module ukv_rd_place
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Completions
    ukv_cpl_if.dst cpl,

    // Tag lookup
    output logic [READ_SLOT_W-1:0] lookup_slot,
    input  logic                   lookup_pending,
    input  logic [            1:0] lookup_gen_bits,
    input  logic [      CTX_W-1:0] lookup_ctx,
    input  logic                   lookup_first,
    input  logic [ LINE_IDX_W-1:0] lookup_end_line,
    input  logic                   lookup_to_buffer,

    // Slots held for the sweep
    output logic                   busy_valid[3],
    output logic [READ_SLOT_W-1:0] busy_slot [3],

    // Tag end
    output logic                   end_valid,
    output logic [READ_SLOT_W-1:0] end_slot,

    // Command state
    output logic                   state_valid,
    output logic       [CTX_W-1:0] state_ctx,
    output logic                   state_line0,
    output logic                   state_end,
    output logic                   state_first,
    output logic                   state_error,
    input  logic                   state_last,
    input  rd_status_e             state_status,
    input  rd_kind_e               state_kind,
    input  val_meta_t              state_meta,

    // Done messages
    input  logic                   done_pick_valid,
    input  logic       [CTX_W-1:0] done_pick_ctx,
    output logic                   done_take,
    input  rd_kind_e               done_kind,
    input  val_meta_t              done_meta,
    input  rd_status_e             done_status,

    // Buffer writes
    output logic                  write_valid,
    output logic [     CTX_W-1:0] write_ctx,
    output logic [LINE_IDX_W-1:0] write_line,
    output logic [    DATA_W-1:0] write_data,

    // Error reports
    output logic                   error_valid,
    output logic [READ_SLOT_W-1:0] error_slot,
    output logic [      TAG_W-1:0] error_tag,
    output logic                   stale_valid,

    // Validator channel
    ukv_rdval_if.src rdval
);

  // Beat as it arrives from the receive queue, header fields valid on the first beat
  logic                   in_valid;
  logic                   in_sop;
  logic                   in_eop;
  logic [      TAG_W-1:0] in_tag;
  logic                   in_error;
  logic                   in_has_data;
  logic [           11:0] in_byte_count;
  logic [            9:0] in_len_dw;
  logic [     DATA_W-1:0] in_data;
  logic [       BE_W-1:0] in_be;

  // Packet context held from the first beat
  logic                   packet_open;
  logic                   packet_ok;
  logic [READ_SLOT_W-1:0] packet_slot;
  logic [      CTX_W-1:0] packet_ctx;
  logic [ LINE_IDX_W-1:0] packet_line;
  logic                   packet_to_buffer;
  logic                   packet_first;
  logic                   packet_ends;
  logic                   packet_error;
  logic                   packet_has_data;

  // Beat resolved against its tag
  logic                   first_ok;
  logic [ LINE_IDX_W-1:0] cover_lines;
  logic [ LINE_IDX_W-1:0] start_line;
  logic                   beat_ok;
  logic [READ_SLOT_W-1:0] beat_slot;
  logic [      CTX_W-1:0] beat_ctx;
  logic [ LINE_IDX_W-1:0] beat_line;
  logic                   beat_to_buffer;
  logic                   beat_first;
  logic                   beat_ends;
  logic                   beat_error;
  logic                   beat_has_data;

  // Placement stage
  logic                   place_valid;
  logic                   place_sop;
  logic                   place_eop;
  logic                   place_ok;
  logic [READ_SLOT_W-1:0] place_slot;
  logic [      TAG_W-1:0] place_tag;
  logic [      CTX_W-1:0] place_ctx;
  logic [ LINE_IDX_W-1:0] place_line;
  logic                   place_to_buffer;
  logic                   place_first;
  logic                   place_ends;
  logic                   place_error;
  logic                   place_has_data;
  logic [     DATA_W-1:0] place_data;
  logic                   place_line0;
  logic                   message_valid;

  // Take the beat straight from the receive queue's output register
  assign in_valid = rst_n && cpl.valid;
  assign in_sop = cpl.sop;
  assign in_eop = cpl.eop;
  assign in_data = cpl.data;
  assign in_be = cpl.be;
  assign in_tag = cpl.hdr.tag;
  assign in_error = (cpl.hdr.cpl_status != CPL_SC);
  assign in_has_data = (cpl.hdr.ttype == TLP_CPLD);
  assign in_byte_count = cpl.hdr.byte_count;
  assign in_len_dw = cpl.hdr.len_dw;

  // Look up the tag on the first beat. A tag that ends in the placement stage this cycle counts
  // as gone.
  assign lookup_slot = in_tag[READ_SLOT_W-1:0];
  assign first_ok = ((in_tag[TAG_W-1:READ_SLOT_W] == TAG_READ_GEN0) ||
                     (in_tag[TAG_W-1:READ_SLOT_W] == TAG_READ_GEN1)) &&
      lookup_pending && (lookup_gen_bits == in_tag[TAG_W-1:READ_SLOT_W]) &&
      !(end_valid && (end_slot == lookup_slot));

  // Find the line of the first beat from the bytes still to come, modulo the region size
  assign cover_lines = in_byte_count[LINE_SHIFT+:LINE_IDX_W] +
      LINE_IDX_W'(in_byte_count[LINE_SHIFT-1:0] != '0);
  assign start_line = lookup_end_line - cover_lines;

  always_comb begin
    if (in_sop) begin
      beat_ok        = first_ok;
      beat_slot      = lookup_slot;
      beat_ctx       = lookup_ctx;
      beat_line      = start_line;
      beat_to_buffer = lookup_to_buffer;
      beat_first     = lookup_first;
      beat_ends      = in_error || (in_byte_count == {in_len_dw, 2'b00});
      beat_error     = in_error;
      beat_has_data  = in_has_data && !in_error;
    end else begin
      beat_ok        = packet_ok;
      beat_slot      = packet_slot;
      beat_ctx       = packet_ctx;
      beat_line      = packet_line + 1'b1;
      beat_to_buffer = packet_to_buffer;
      beat_first     = packet_first;
      beat_ends      = packet_ends;
      beat_error     = packet_error;
      beat_has_data  = packet_has_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
    end else if (in_valid) begin
      packet_open <= !in_eop;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      packet_ok        <= beat_ok;
      packet_slot      <= beat_slot;
      packet_ctx       <= beat_ctx;
      packet_line      <= beat_line;
      packet_to_buffer <= beat_to_buffer;
      packet_first     <= beat_first;
      packet_ends      <= beat_ends;
      packet_error     <= beat_error;
      packet_has_data  <= beat_has_data;
    end
  end

  // Advance to placement
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_valid <= 1'b0;
    end else begin
      place_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    place_sop       <= in_sop;
    place_eop       <= in_eop;
    place_ok        <= beat_ok;
    place_slot      <= beat_slot;
    place_tag       <= in_tag;
    place_ctx       <= beat_ctx;
    place_line      <= beat_line;
    place_to_buffer <= beat_to_buffer;
    place_first     <= beat_first;
    place_ends      <= beat_ends;
    place_error     <= beat_error;
    place_has_data  <= beat_has_data;
    for (int lane = 0; lane < BE_W; lane++) begin
      place_data[lane*8+:8] <= in_be[lane] ? in_data[lane*8+:8] : 8'h00;
    end
  end

  // Tell the sweep which slots are in use here
  assign busy_valid[0] = in_valid && in_sop;
  assign busy_slot[0]  = lookup_slot;
  assign busy_valid[1] = packet_open && packet_ok;
  assign busy_slot[1]  = packet_slot;
  assign busy_valid[2] = place_valid && place_ok;
  assign busy_slot[2]  = place_slot;

  // Write the beat and end its tag
  assign place_line0 = place_valid && place_ok && place_has_data && (place_line == '0);

  assign write_valid = place_valid && place_ok && place_has_data && place_to_buffer;
  assign write_ctx   = place_ctx;
  assign write_line  = place_line;
  assign write_data  = place_data;

  assign end_valid   = place_valid && place_ok && place_eop && place_ends;
  assign end_slot    = place_slot;

  assign state_valid = place_valid && place_ok;
  assign state_ctx   = place_ctx;
  assign state_line0 = place_line0;
  assign state_end   = place_eop && place_ends;
  assign state_first = place_first;
  assign state_error = place_error;

  assign error_valid = place_valid && place_ok && place_sop && place_error;
  assign error_slot  = place_slot;
  assign error_tag   = place_tag;
  assign stale_valid = place_valid && place_sop && !place_ok;

  // Send line messages first, done messages in free cycles
  assign done_take = done_pick_valid && !place_line0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      message_valid <= 1'b0;
    end else begin
      message_valid <= place_line0 || done_pick_valid;
    end
  end

  assign rdval.valid = rst_n && message_valid;

  always_ff @(posedge clk) begin
    if (place_line0) begin
      rdval.msg.ctx        <= place_ctx;
      rdval.msg.kind       <= state_kind;
      rdval.msg.meta       <= state_meta;
      rdval.msg.line_valid <= 1'b1;
      rdval.msg.done       <= state_last;
      rdval.msg.status     <= state_status;
      rdval.msg.data       <= place_data;
    end else begin
      rdval.msg.ctx        <= done_pick_ctx;
      rdval.msg.kind       <= done_kind;
      rdval.msg.meta       <= done_meta;
      rdval.msg.line_valid <= 1'b0;
      rdval.msg.done       <= 1'b1;
      rdval.msg.status     <= done_status;
      rdval.msg.data       <= '0;
    end
  end

endmodule
