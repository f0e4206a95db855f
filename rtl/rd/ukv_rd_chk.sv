// Read engine checker

module ukv_rd_chk
  import ukv_pkg::*;
#(
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic clk,
    input logic rst_n,

    // Commands and requests
    input logic                    rdcmd_valid,
    input logic       [ CTX_W-1:0] rdcmd_ctx,
    input rd_kind_e                rdcmd_kind,
    input logic                    txreq_valid,
    input logic                    txreq_ready,
    input logic                    txreq_sop,
    input logic                    txreq_eop,
    input tlp_hdr_t                txreq_hdr,
    input logic       [DATA_W-1:0] txreq_data,
    input logic       [  BE_W-1:0] txreq_be,
    input logic                    stage_ready,
    input logic                    copy_valid,
    input logic                    copy_ready,
    input logic       [ CTX_W-1:0] copy_ctx,
    input logic       [       2:0] copy_line,
    input logic       [DATA_W-1:0] copy_data,
    input logic                    value_ready,
    input logic                    image_ready,
    input logic                    rdval_valid,
    input logic       [ CTX_W-1:0] rdval_ctx,
    input rd_kind_e                rdval_kind,
    input logic                    rdval_line_valid,
    input logic                    rdval_done,
    input rd_status_e              rdval_status,

    // Tag slots
    input logic                   alloc_valid,
    input logic [READ_SLOT_W-1:0] alloc_slot,
    input logic [    TABLE_W-1:0] alloc_table,
    input logic                   end_valid,
    input logic [READ_SLOT_W-1:0] end_slot,
    input logic                   end_malformed,
    input logic                   end_stamped,
    input logic                   sent_valid,
    input logic                   sent_accept,
    input logic [READ_SLOT_W-1:0] sent_slot,
    input logic [            1:0] sent_gen_bits,
    input logic                   advance_valid,
    input logic [READ_SLOT_W-1:0] advance_slot,
    input logic                   timeout_valid,
    input logic [READ_SLOT_W-1:0] timeout_slot,
    input logic [            1:0] timeout_gen_bits,
    input logic                   release_valid,
    input logic [READ_SLOT_W-1:0] release_slot,
    input logic                   state_valid,
    input logic [READ_SLOT_W-1:0] state_slot,
    input logic                   stale_valid,
    input logic [      TAG_W-1:0] stale_tag,

    // Completion checks on the first beat
    input logic first_valid,
    input logic first_ok,
    input logic first_error,
    input logic first_bad_addr,
    input logic first_bad_count,
    input logic first_has_data,
    input logic first_too_long,
    input logic first_bad_end,

    // Quarantine bound
    input logic [QUARANTINE_W-1:0]                limit,
    input logic [      TABLES-1:0][READ_SLOT_W:0] bound_count,
    input logic [      TABLES-1:0]                at_bound,
    input logic                                   accept_valid,
    input logic                                   accept_refused,
    input logic [     TABLE_W-1:0]                accept_table,
    input logic                                   follow_refused,
    input logic [     TABLE_W-1:0]                follow_table,
    input logic                                   stat_refused,

    // Buffer
    input logic                  write_valid,
    input logic [           3:0] write_banks,
    input logic [     CTX_W-1:0] write_ctx,
    input logic [LINE_IDX_W-1:0] write_line,
    input logic [    DATA_W-1:0] write_data,
    input logic [           3:0] bank_en,
    input logic [           3:0] bank_we,
    input logic [           7:0] bank_addr  [4],
    input logic [    DATA_W-1:0] bank_wdata [4]
);

  logic     [NUM_READ_SLOTS-1:0] pending;
  logic     [NUM_READ_SLOTS-1:0] quarantined;
  logic     [NUM_READ_SLOTS-1:0] sent;
  logic     [     READ_SLOT_W:0] pending_count;
  logic     [       NUM_CTX-1:0] open;
  logic     [       NUM_CTX-1:0] line_sent;
  rd_kind_e                      open_kind       [       NUM_CTX];
  logic     [               1:0] write_bank;
  logic     [               1:0] copy_bank;
  logic     [       TABLE_W-1:0] slot_table      [NUM_READ_SLOTS];
  logic     [NUM_READ_SLOTS-1:0] timed_out;
  logic     [               1:0] timed_out_gen   [NUM_READ_SLOTS];
  logic     [  QUARANTINE_W-1:0] limit_q;
  logic     [     READ_SLOT_W:0] quarantine_count[    NUM_TABLES];
  logic                          refused;
  logic     [       TABLE_W-1:0] issue_table;
  logic     [       TABLE_W-1:0] refused_table;
  logic                          first_checked;
  logic                          failed_read;

  // Track tag slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending       <= '0;
      quarantined   <= '0;
      sent          <= '0;
      pending_count <= '0;
    end else begin
      if (alloc_valid) begin
        pending[alloc_slot] <= 1'b1;
        sent[alloc_slot]    <= 1'b0;
      end
      if (sent_accept) begin
        sent[sent_slot] <= 1'b1;
      end
      if (end_valid) begin
        pending[end_slot] <= 1'b0;
      end
      if (end_valid && end_malformed) begin
        quarantined[end_slot] <= 1'b1;
      end
      if (timeout_valid) begin
        pending[timeout_slot]     <= 1'b0;
        quarantined[timeout_slot] <= 1'b1;
      end
      if (release_valid) begin
        quarantined[release_slot] <= 1'b0;
      end
      pending_count <= pending_count + (READ_SLOT_W + 1)'(alloc_valid) -
          (READ_SLOT_W + 1)'(end_valid) - (READ_SLOT_W + 1)'(timeout_valid);
    end
  end

  // Track commands per context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open      <= '0;
      line_sent <= '0;
    end else begin
      if (rdval_valid && rdval_done) begin
        open[rdval_ctx] <= 1'b0;
      end
      if (rdval_valid && rdval_line_valid) begin
        line_sent[rdval_ctx] <= 1'b1;
      end
      if (rdcmd_valid) begin
        open[rdcmd_ctx]      <= 1'b1;
        line_sent[rdcmd_ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rdcmd_valid) begin
      open_kind[rdcmd_ctx] <= rdcmd_kind;
    end
  end

  // Record the table of each slot and the tag of each timeout
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      slot_table[alloc_slot] <= (TABLES > 1) ? alloc_table : '0;
    end
    if (timeout_valid) begin
      timed_out_gen[timeout_slot] <= timeout_gen_bits;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timed_out <= '0;
    end else begin
      if (timeout_valid) begin
        timed_out[timeout_slot] <= 1'b1;
      end
      if (alloc_valid) begin
        timed_out[alloc_slot] <= 1'b0;
      end
    end
  end

  // Count quarantined slots per table, and keep the limit that the bound flags were set against
  always_comb begin
    for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
      quarantine_count[table_index] = '0;
      for (int slot = 0; slot < NUM_READ_SLOTS; slot++) begin
        if (quarantined[slot] && (slot_table[slot] == TABLE_W'(table_index))) begin
          quarantine_count[table_index] = quarantine_count[table_index] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    limit_q <= limit;
  end

  assign refused = (accept_valid && accept_refused) || follow_refused;
  assign first_checked = first_valid && first_ok && !first_error;
  assign failed_read = rdval_valid && rdval_done &&
      ((rdval_status == RS_CPL_ERROR) || (rdval_status == RS_TIMEOUT) || (rdval_status == RS_MALFORMED));

  assign write_bank = write_line[1:0];
  assign copy_bank = copy_line[1:0];

  // Tag slots return exactly once
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> !pending[alloc_slot] && !quarantined[alloc_slot]);
  a_end_pending :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> pending[end_slot]);
  a_timeout_pending :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_valid |-> pending[timeout_slot]);
  a_end_timeout_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && timeout_valid |-> end_slot != timeout_slot);
  // The command state takes a timeout a cycle late, so no completion of the slot may reach it
  // in either cycle
  a_timeout_state_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_valid |-> !(state_valid && (state_slot == timeout_slot)) ##1
      !(state_valid && (state_slot == $past(
      timeout_slot
  ))));
  a_advance_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance_valid |-> pending[advance_slot] && !(end_valid && (end_slot == advance_slot)));

  // Every read notice names a pending request not yet sent, a CAS notice is ignored, and only a
  // sent request times out
  a_sent_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid && sent_gen_bits != TAG_LOCK |-> sent_accept && !sent[sent_slot]);
  a_sent_lock_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid && sent_gen_bits == TAG_LOCK |-> !sent_accept);
  a_timeout_sent :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_valid |-> sent[timeout_slot]);
  a_release_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> quarantined[release_slot]);
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_count <= (READ_SLOT_W + 1)'(NUM_READ_SLOTS));

  // Requests carry legal read tags and hold still under backpressure
  a_tag_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      txreq_valid |-> (txreq_hdr.tag[9:8] == TAG_READ_GEN0) || (txreq_hdr.tag[9:8] == TAG_READ_GEN1));
  a_txreq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      txreq_valid && !txreq_ready |=> txreq_valid && $stable(
      txreq_hdr
  ) && $stable(
      txreq_sop
  ) && $stable(
      txreq_eop
  ));
  a_txreq_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      txreq_valid |-> txreq_sop && txreq_eop && (txreq_hdr.ttype == TLP_MRD) && (txreq_data == '0) &&
      (txreq_be == '0));

  // One command per context, a line message before the done, one done
  a_cmd_one_per_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) rdcmd_valid |-> !open[rdcmd_ctx]);
  a_msg_open :
  assert property (@(posedge clk) disable iff (!rst_n) rdval_valid |-> open[rdval_ctx]);
  a_msg_one_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid && rdval_line_valid |-> !line_sent[rdval_ctx]);
  a_msg_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid |-> rdval_kind == open_kind[rdval_ctx]);
  a_msg_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdval_valid |-> rdval_line_valid || rdval_done);

  // Completion writes always reach their bank, and only for object reads
  a_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> bank_en[write_bank] && bank_we[write_bank] &&
      (bank_addr[write_bank] == {write_ctx, write_line[2]}) &&
      (bank_wdata[write_bank] == write_data));
  a_write_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_banks == (write_valid ? 4'(1 << write_bank) : 4'd0));
  a_malformed_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid && end_malformed |-> !write_valid);
  a_write_object_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> open[write_ctx] && (open_kind[write_ctx] == RD_OBJECT));

  // A copy write is taken only into a bank that no completion writes, lands in the cycle of
  // its ready, and holds still until then
  a_copy_below_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_ready |-> copy_valid && !(write_valid && (write_bank == copy_bank)));
  a_copy_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_ready |-> bank_en[copy_bank] && bank_we[copy_bank] &&
      (bank_addr[copy_bank] == {copy_ctx, copy_line[2]}) && (bank_wdata[copy_bank] == copy_data));
  a_copy_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid && !copy_ready |=> copy_valid && $stable(
      copy_ctx
  ) && $stable(
      copy_line
  ) && $stable(
      copy_data
  ));
  c_copy_behind_completion :
  cover property (@(posedge clk) disable iff (!rst_n)
      copy_valid && !copy_ready && write_valid && (write_bank == copy_bank));

  // Each table's count matches its quarantined slots, a read is issued only below the bound
  // and refused only at it, and every refusal is counted once
  for (genvar table_index = 0; table_index < TABLES; table_index++) begin : g_bound
    a_quarantine_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        bound_count[table_index] == quarantine_count[table_index]);
    a_bound_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        at_bound[table_index] == (quarantine_count[table_index] >= (READ_SLOT_W + 1)'(limit_q)));
  end

  assign issue_table   = (TABLES > 1) ? alloc_table : '0;
  assign refused_table = (TABLES > 1) ? (follow_refused ? follow_table : accept_table) : '0;

  a_no_read_at_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> quarantine_count[issue_table] < (READ_SLOT_W + 1)'(limit_q));
  a_refused_at_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      refused |-> quarantine_count[refused_table] >= (READ_SLOT_W + 1)'(limit_q));
  a_refused_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(accept_valid && accept_refused && follow_refused));
  a_refused_counted :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> stat_refused);
  a_refused_once :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 stat_refused |-> $past(refused));

  // Each refusal, malformed kind, late stamp, late completion after a timeout and failed read
  // kind
  c_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) accept_valid && accept_refused);
  c_follow_refused :
  cover property (@(posedge clk) disable iff (!rst_n) follow_refused);
  c_malformed_lower_addr :
  cover property (@(posedge clk) disable iff (!rst_n) first_checked && first_bad_addr);
  c_malformed_byte_count :
  cover property (@(posedge clk) disable iff (!rst_n) first_checked && first_bad_count);
  c_malformed_no_data :
  cover property (@(posedge clk) disable iff (!rst_n) first_checked && !first_has_data);
  c_malformed_beyond_count :
  cover property (@(posedge clk) disable iff (!rst_n) first_checked && first_too_long);
  c_malformed_short :
  cover property (@(posedge clk) disable iff (!rst_n) first_checked && first_bad_end);
  c_late_stamp :
  cover property (@(posedge clk) disable iff (!rst_n) end_valid && end_malformed && !end_stamped);
  c_timeout_late_completion :
  cover property (@(posedge clk) disable iff (!rst_n)
      stale_valid && timed_out[stale_tag[READ_SLOT_W-1:0]] &&
      (timed_out_gen[stale_tag[READ_SLOT_W-1:0]] == stale_tag[TAG_W-1:READ_SLOT_W]));
  c_failed_bucket :
  cover property (@(posedge clk) disable iff (!rst_n) failed_read && (rdval_kind == RD_BUCKET));
  c_failed_object :
  cover property (@(posedge clk) disable iff (!rst_n) failed_read && (rdval_kind == RD_OBJECT));
  c_failed_version :
  cover property (@(posedge clk) disable iff (!rst_n) failed_read && (rdval_kind == RD_VERSION));
  c_failed_line0 :
  cover property (@(posedge clk) disable iff (!rst_n) failed_read && (rdval_kind == RD_LINE0));

  // Nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !stage_ready && !copy_ready && !value_ready && !image_ready && !txreq_valid &&
      !rdval_valid);

endmodule

bind ukv_rd ukv_rd_chk #(
    .TABLES(TABLES)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rdcmd_valid     (rdcmd.valid),
    .rdcmd_ctx       (rdcmd.cmd.ctx),
    .rdcmd_kind      (rdcmd.cmd.kind),
    .txreq_valid     (txreq.valid),
    .txreq_ready     (txreq.ready),
    .txreq_sop       (txreq.sop),
    .txreq_eop       (txreq.eop),
    .txreq_hdr       (txreq.hdr),
    .txreq_data      (txreq.data),
    .txreq_be        (txreq.be),
    .stage_ready     (stage.ready),
    .copy_valid      (copy_wr.valid),
    .copy_ready      (copy_wr.ready),
    .copy_ctx        (copy_wr.ctx),
    .copy_line       (copy_wr.line),
    .copy_data       (copy_wr.data),
    .value_ready     (value_rd.req_ready),
    .image_ready     (image_rd.req_ready),
    .rdval_valid     (rdval.valid),
    .rdval_ctx       (rdval.msg.ctx),
    .rdval_kind      (rdval.msg.kind),
    .rdval_line_valid(rdval.msg.line_valid),
    .rdval_done      (rdval.msg.done),
    .rdval_status    (rdval.msg.status),
    .alloc_valid     (alloc_valid),
    .alloc_slot      (alloc_slot),
    .alloc_table     (alloc_table),
    .end_valid       (end_valid),
    .end_slot        (end_slot),
    .end_malformed   (end_malformed),
    .end_stamped     (end_stamped),
    .sent_valid      (sent_valid),
    .sent_accept     (sent_accept),
    .sent_slot       (sent_slot),
    .sent_gen_bits   (sent_gen_bits),
    .advance_valid   (advance_valid),
    .advance_slot    (advance_slot),
    .timeout_valid   (timeout_valid),
    .timeout_slot    (timeout_slot),
    .timeout_gen_bits(sweep_lookup_gen_bits),
    .release_valid   (release_valid),
    .release_slot    (release_slot),
    .state_valid     (state_valid),
    .state_slot      (u_place.place_slot),
    .stale_valid     (stale_valid),
    .stale_tag       (u_place.place_tag),
    .first_valid     (u_place.in_valid && u_place.in_sop),
    .first_ok        (u_place.first_ok),
    .first_error     (u_place.in_error),
    .first_bad_addr  (u_place.bad_addr),
    .first_bad_count (u_place.bad_count),
    .first_has_data  (u_place.in_has_data),
    .first_too_long  (u_place.too_long),
    .first_bad_end   (u_place.bad_end),
    .limit           (cfg.cfg.quarantine_max),
    .bound_count     (u_bound.count),
    .at_bound        (table_bound),
    .accept_valid    (accept_valid),
    .accept_refused  (accept_refused),
    .accept_table    (u_issue.new_req.table_id),
    .follow_refused  (follow_refused),
    .follow_table    (u_issue.follow_req.table_id),
    .stat_refused    (evt.stat_inc[STAT_READ_REFUSED]),
    .write_valid     (write_valid),
    .write_banks     (write_banks),
    .write_ctx       (write_ctx),
    .write_line      (write_line),
    .write_data      (write_data),
    .bank_en         (u_buf.bank_en),
    .bank_we         (u_buf.bank_we),
    .bank_addr       (u_buf.bank_addr),
    .bank_wdata      (u_buf.bank_wdata)
);
