// Completion placement and validator channel

module ukv_rd_place
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,

    // Completions
    ukv_cpl_if.dst cpl,

    // Tag lookup
    output logic [READ_SLOT_W-1:0] lookup_slot,
    input  logic                   lookup_pending,
    input  logic [            1:0] lookup_gen_bits,
    input  logic [      CTX_W-1:0] lookup_ctx,
    input  logic                   lookup_first,
    input  logic [ LINE_IDX_W-1:0] lookup_end_line,
    input  logic [ LINE_IDX_W-1:0] lookup_next_line,
    input  logic                   lookup_to_buffer,
    input  logic                   lookup_dword,
    input  logic [            6:0] lookup_low_addr,

    // Piece taken with more to come
    output logic                   advance_valid,
    output logic [READ_SLOT_W-1:0] advance_slot,
    output logic [ LINE_IDX_W-1:0] advance_next_line,
    output logic [            6:0] advance_low_addr,

    // Slots held for the sweep
    output logic                   busy_valid[3],
    output logic [READ_SLOT_W-1:0] busy_slot [3],

    // Tag end
    output logic                   end_valid,
    output logic [READ_SLOT_W-1:0] end_slot,
    output logic                   end_malformed,

    // Command state
    output logic                   state_valid,
    output logic       [CTX_W-1:0] state_ctx,
    output logic                   state_line0,
    output logic                   state_end,
    output logic                   state_first,
    output logic                   state_error,
    output logic                   state_malformed,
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
    output logic [           3:0] write_banks,
    output logic [     CTX_W-1:0] write_ctx,
    output logic [LINE_IDX_W-1:0] write_line,
    output logic [    DATA_W-1:0] write_data,

    // Error reports
    output logic                   error_valid,
    output logic                   error_malformed,
    output logic [READ_SLOT_W-1:0] error_slot,
    output logic [      TAG_W-1:0] error_tag,
    output logic                   stale_valid,

    // Validator channel
    ukv_rdval_if.src rdval
);

  localparam int unsigned LEN_BYTES_W = 13;

  // Beat registered on entry
  logic                   in_valid;
  logic                   in_sop;
  logic                   in_eop;
  logic [      TAG_W-1:0] in_tag;
  logic                   in_error;
  logic                   in_has_data;
  logic [           11:0] in_byte_count;
  logic [            6:0] in_lower_addr;
  logic [            9:0] in_len_dw;
  logic [     DATA_W-1:0] in_data;
  logic [       BE_W-1:0] in_be;

  // Shape of the completion against the rest of its read
  logic [LEN_BYTES_W-1:0] len_bytes;
  logic [LEN_BYTES_W-1:0] count_bytes;
  logic [ LINE_IDX_W-1:0] lines_left;
  logic [           11:0] expect_count;
  logic                   bad_addr;
  logic                   bad_count;
  logic                   too_long;
  logic                   short_piece;
  logic                   bad_end;
  logic                   malformed;
  logic                   complete;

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
  logic                   beat_ok;
  logic                   beat_malformed;
  logic [READ_SLOT_W-1:0] beat_slot;
  logic [      CTX_W-1:0] beat_ctx;
  logic [ LINE_IDX_W-1:0] beat_line;
  logic                   beat_to_buffer;
  logic                   beat_first;
  logic                   beat_ends;
  logic                   beat_error;
  logic                   beat_has_data;
  logic                   beat_writes;

  // Placement stage
  logic                   place_valid;
  logic                   place_sop;
  logic                   place_eop;
  logic                   place_ok;
  logic                   place_malformed;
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
  logic [            3:0] place_banks;
  logic                   place_line0;
  logic                   message_valid;

  // Register the beat from the receive queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= cpl.valid;
    end
  end

  always_ff @(posedge clk) begin
    in_sop        <= cpl.sop;
    in_eop        <= cpl.eop;
    in_tag        <= cpl.hdr.tag;
    in_error      <= (cpl.hdr.cpl_status != CPL_SC);
    in_has_data   <= (cpl.hdr.ttype == TLP_CPLD);
    in_byte_count <= cpl.hdr.byte_count;
    in_lower_addr <= cpl.hdr.lower_addr;
    in_len_dw     <= cpl.hdr.len_dw;
    in_data       <= cpl.data;
    in_be         <= cpl.be;
  end

  // Look up the tag on the first beat. A tag that ends in the placement stage this cycle counts
  // as gone.
  assign lookup_slot = in_tag[READ_SLOT_W-1:0];
  assign first_ok = ((in_tag[TAG_W-1:READ_SLOT_W] == TAG_READ_GEN0) ||
                     (in_tag[TAG_W-1:READ_SLOT_W] == TAG_READ_GEN1)) &&
      lookup_pending && (lookup_gen_bits == in_tag[TAG_W-1:READ_SLOT_W]) &&
      !(end_valid && (end_slot == lookup_slot));

  // Check the piece against the bytes still expected. A length of 0 is 1024 DW.
  assign len_bytes = {in_len_dw == '0, in_len_dw, 2'b00};
  assign count_bytes = LEN_BYTES_W'(in_byte_count);
  assign lines_left = lookup_end_line - lookup_next_line;
  assign expect_count = lookup_dword ? 12'd4 : 12'({lines_left, LINE_SHIFT'(0)});

  assign bad_addr = (in_lower_addr != lookup_low_addr);
  assign bad_count = (in_byte_count != expect_count);
  assign too_long = (len_bytes > count_bytes);
  assign short_piece = (len_bytes < count_bytes);
  assign bad_end = short_piece && ((in_lower_addr[LINE_SHIFT-1:0] + len_bytes[LINE_SHIFT-1:0]) != '0);
  assign malformed = !in_error && (bad_addr || bad_count || !in_has_data || too_long || bad_end);
  assign complete = (len_bytes == count_bytes);

  always_comb begin
    if (in_sop) begin
      beat_ok        = first_ok;
      beat_malformed = first_ok && malformed;
      beat_slot      = lookup_slot;
      beat_ctx       = lookup_ctx;
      beat_line      = lookup_next_line;
      beat_to_buffer = lookup_to_buffer;
      beat_first     = lookup_first;
      beat_ends      = in_error || malformed || complete;
      beat_error     = in_error;
      beat_has_data  = in_has_data && !in_error && !malformed;
    end else begin
      beat_ok        = packet_ok;
      beat_malformed = 1'b0;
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

  // Move the expected byte past a good piece that leaves more to come
  assign advance_valid = in_valid && in_sop && first_ok && !in_error && !malformed && !complete;
  assign advance_slot = lookup_slot;
  assign advance_next_line = lookup_next_line + LINE_IDX_W'(in_len_dw[9:4]);
  assign advance_low_addr = in_lower_addr + len_bytes[6:0];

  // Hold the packet, dropping what follows a malformed first beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
    end else if (in_valid) begin
      packet_open <= !in_eop;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      packet_ok        <= beat_ok && !beat_malformed;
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
  assign beat_writes = in_valid && beat_ok && beat_has_data && beat_to_buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_valid <= 1'b0;
      place_banks <= '0;
    end else begin
      place_valid <= in_valid;
      place_banks <= beat_writes ? 4'(1 << beat_line[1:0]) : '0;
    end
  end

  always_ff @(posedge clk) begin
    place_sop       <= in_sop;
    place_eop       <= in_eop;
    place_ok        <= beat_ok;
    place_malformed <= beat_malformed;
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
  assign busy_slot[0] = lookup_slot;
  assign busy_valid[1] = packet_open && packet_ok;
  assign busy_slot[1] = packet_slot;
  assign busy_valid[2] = place_valid && place_ok;
  assign busy_slot[2] = place_slot;

  // Write the beat and end its tag
  assign place_line0 = place_valid && place_ok && place_has_data && (place_line == '0);

  assign write_valid = place_valid && place_ok && place_has_data && place_to_buffer;
  assign write_banks = place_banks;
  assign write_ctx = place_ctx;
  assign write_line = place_line;
  assign write_data = place_data;

  assign end_valid = place_valid && place_ok && ((place_eop && place_ends) || place_malformed);
  assign end_slot = place_slot;
  assign end_malformed = place_malformed;

  assign state_valid = place_valid && place_ok;
  assign state_ctx = place_ctx;
  assign state_line0 = place_line0;
  assign state_end = (place_eop && place_ends) || place_malformed;
  assign state_first = place_first;
  assign state_error = place_error || place_malformed;
  assign state_malformed = place_malformed;

  assign error_valid = place_valid && place_ok && place_sop && (place_error || place_malformed);
  assign error_malformed = place_malformed;
  assign error_slot = place_slot;
  assign error_tag = place_tag;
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

  assign rdval.valid = port_rst_n && message_valid;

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
