// Read engine

module ukv_rd
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic            clk,
    input logic            rst_n,
          ukv_cfg_if.unit  cfg,
          ukv_rdcmd_if.dst rdcmd,
          ukv_txreq_if.src txreq,
          ukv_sent_if.dst  sent,
          ukv_cpl_if.dst   cpl,
          ukv_rdval_if.src rdval,
          ukv_bufwr_if.dst stage,
          ukv_bufwr_if.dst copy_wr,
          ukv_bufrd_if.dst value_rd,
          ukv_bufrd_if.dst image_rd,
          ukv_event_if.src evt
);

  logic                               unit_rst_n;
  logic       [    STAMP_W-1:0]       now;
  logic       [     TABLES-1:0][15:0] table_req_id;
  logic       [     TABLES-1:0]       table_ido;
  logic                               sent_valid;
  logic       [READ_SLOT_W-1:0]       sent_slot;
  logic       [            1:0]       sent_gen_bits;
  logic                               sent_accept;

  // Command queue
  logic                               head_valid;
  rd_cmd_t                            head_cmd;
  logic                               head_pop;

  // Tag slots
  logic                               pick_valid;
  logic       [READ_SLOT_W-1:0]       pick_slot;
  logic       [            1:0]       pick_gen_bits;
  logic                               alloc_valid;
  logic       [READ_SLOT_W-1:0]       alloc_slot;
  logic       [      CTX_W-1:0]       alloc_ctx;
  logic       [    TABLE_W-1:0]       alloc_table;
  logic                               alloc_first;
  logic       [ LINE_IDX_W-1:0]       alloc_end_line;
  logic       [ LINE_IDX_W-1:0]       alloc_start_line;
  logic                               alloc_to_buffer;
  logic                               alloc_dword;
  logic       [     ADDR_W-1:0]       alloc_addr;
  logic       [READ_SLOT_W-1:0]       cpl_lookup_slot;
  logic                               cpl_lookup_pending;
  logic       [            1:0]       cpl_lookup_gen_bits;
  logic       [      CTX_W-1:0]       cpl_lookup_ctx;
  logic                               cpl_lookup_first;
  logic       [ LINE_IDX_W-1:0]       cpl_lookup_end_line;
  logic       [ LINE_IDX_W-1:0]       cpl_lookup_next_line;
  logic                               cpl_lookup_to_buffer;
  logic                               cpl_lookup_dword;
  logic       [            6:0]       cpl_lookup_low_addr;
  logic                               advance_valid;
  logic       [READ_SLOT_W-1:0]       advance_slot;
  logic       [ LINE_IDX_W-1:0]       advance_next_line;
  logic       [            6:0]       advance_low_addr;
  logic       [READ_SLOT_W-1:0]       sweep_lookup_slot;
  logic                               sweep_lookup_pending;
  logic                               sweep_lookup_sent;
  logic                               sweep_lookup_quarantined;
  logic                               sweep_lookup_malformed;
  logic                               sweep_lookup_restamp;
  logic       [    TABLE_W-1:0]       sweep_lookup_table;
  logic       [            1:0]       sweep_lookup_gen_bits;
  logic       [      CTX_W-1:0]       sweep_lookup_ctx;
  logic                               sweep_lookup_first;
  logic                               end_valid;
  logic       [READ_SLOT_W-1:0]       end_slot;
  logic                               end_malformed;
  logic                               end_stamped;
  logic                               malformed_end;
  logic       [    TABLE_W-1:0]       end_table;
  logic                               timeout_valid;
  logic       [READ_SLOT_W-1:0]       timeout_slot;
  logic                               release_valid;
  logic       [READ_SLOT_W-1:0]       release_slot;
  logic                               restamp_valid;
  logic       [READ_SLOT_W-1:0]       restamp_slot;
  logic       [     TABLES-1:0]       table_bound;
  logic                               busy_valid               [3];
  logic       [READ_SLOT_W-1:0]       busy_slot                [3];

  // Command state
  logic                               accept_valid;
  logic       [      CTX_W-1:0]       accept_ctx;
  logic                               accept_refused;
  rd_kind_e                           accept_kind;
  val_meta_t                          accept_meta;
  logic       [            1:0]       accept_requests;
  logic       [ LINE_IDX_W-1:0]       accept_next_line;
  logic                               follow_pick_valid;
  logic       [      CTX_W-1:0]       follow_pick_ctx;
  logic                               follow_take;
  logic       [      CTX_W-1:0]       follow_lookup_ctx;
  logic       [ LINE_IDX_W-1:0]       follow_next_line;
  logic                               follow_issued;
  logic       [      CTX_W-1:0]       follow_issued_ctx;
  logic                               follow_refused;
  logic       [      CTX_W-1:0]       follow_refused_ctx;
  logic                               state_valid;
  logic       [      CTX_W-1:0]       state_ctx;
  logic                               state_line0;
  logic                               state_end;
  logic                               state_first;
  logic                               state_error;
  logic                               state_malformed;
  logic                               state_last;
  rd_status_e                         state_status;
  rd_kind_e                           state_kind;
  val_meta_t                          state_meta;
  logic                               done_pick_valid;
  logic       [      CTX_W-1:0]       done_pick_ctx;
  logic                               done_take;
  rd_kind_e                           done_kind;
  val_meta_t                          done_meta;
  rd_status_e                         done_status;

  // Buffer writes
  logic                               write_valid;
  logic       [            3:0]       write_banks;
  logic       [      CTX_W-1:0]       write_ctx;
  logic       [ LINE_IDX_W-1:0]       write_line;
  logic       [     DATA_W-1:0]       write_data;

  // Error reports
  logic                               cpl_error_valid;
  logic                               cpl_error_malformed;
  logic       [READ_SLOT_W-1:0]       cpl_error_slot;
  logic       [      TAG_W-1:0]       cpl_error_tag;
  logic                               stale_valid;
  logic                               log_valid;
  logic       [READ_SLOT_W-1:0]       log_slot;
  err_t                               log_entry;
  logic                               log_pending;
  err_t                               log_pending_entry;
  logic       [     ADDR_W-1:0]       log_addr;

  // Reset the unit's registers from a registered copy of rst_n, so that the port itself drives
  // only the gates that hold the outputs low from the cycle it falls. The registers therefore
  // leave reset one cycle after the port, and the command queue keeps a command that arrives in
  // that cycle.
  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // Count issue time
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Pick the requester ID and IDO enable of each table
  always_comb begin
    for (int index = 0; index < TABLES; index++) begin
      table_req_id[index] = cfg.cfg.tables[index].req_id;
      table_ido[index]    = cfg.cfg.tables[index].ido_enable;
    end
  end

  // Register send notices from the PCIe transmit stream
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      sent_valid <= 1'b0;
    end else begin
      sent_valid <= sent.valid;
    end
  end

  always_ff @(posedge clk) begin
    {sent_gen_bits, sent_slot} <= sent.tag;
  end

  ukv_rd_cmdq u_cmdq (
      .clk       (clk),
      .rst_n     (unit_rst_n),
      .push      (rdcmd.valid),
      .push_cmd  (rdcmd.cmd),
      .head_valid(head_valid),
      .head_cmd  (head_cmd),
      .pop       (head_pop)
  );

  ukv_rd_issue #(
      .TABLES(TABLES)
  ) u_issue (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .port_rst_n        (rst_n),
      .table_req_id      (table_req_id),
      .table_ido         (table_ido),
      .table_bound       (table_bound),
      .head_valid        (head_valid),
      .head_cmd          (head_cmd),
      .head_pop          (head_pop),
      .pick_valid        (pick_valid),
      .pick_slot         (pick_slot),
      .pick_gen_bits     (pick_gen_bits),
      .alloc_valid       (alloc_valid),
      .alloc_slot        (alloc_slot),
      .alloc_ctx         (alloc_ctx),
      .alloc_table       (alloc_table),
      .alloc_first       (alloc_first),
      .alloc_end_line    (alloc_end_line),
      .alloc_start_line  (alloc_start_line),
      .alloc_to_buffer   (alloc_to_buffer),
      .alloc_dword       (alloc_dword),
      .alloc_addr        (alloc_addr),
      .accept_valid      (accept_valid),
      .accept_ctx        (accept_ctx),
      .accept_refused    (accept_refused),
      .accept_kind       (accept_kind),
      .accept_meta       (accept_meta),
      .accept_requests   (accept_requests),
      .accept_next_line  (accept_next_line),
      .follow_pick_valid (follow_pick_valid),
      .follow_pick_ctx   (follow_pick_ctx),
      .follow_take       (follow_take),
      .follow_lookup_ctx (follow_lookup_ctx),
      .follow_next_line  (follow_next_line),
      .follow_issued     (follow_issued),
      .follow_issued_ctx (follow_issued_ctx),
      .follow_refused    (follow_refused),
      .follow_refused_ctx(follow_refused_ctx),
      .txreq             (txreq)
  );

  ukv_rd_tags u_tags (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .pick_valid       (pick_valid),
      .pick_slot        (pick_slot),
      .pick_gen_bits    (pick_gen_bits),
      .alloc_valid      (alloc_valid),
      .alloc_slot       (alloc_slot),
      .alloc_ctx        (alloc_ctx),
      .alloc_table      (alloc_table),
      .alloc_first      (alloc_first),
      .alloc_end_line   (alloc_end_line),
      .alloc_start_line (alloc_start_line),
      .alloc_to_buffer  (alloc_to_buffer),
      .alloc_dword      (alloc_dword),
      .alloc_low_addr   (alloc_addr[6:0]),
      .sent_valid       (sent_valid),
      .sent_slot        (sent_slot),
      .sent_gen_bits    (sent_gen_bits),
      .sent_accept      (sent_accept),
      .cpl_slot         (cpl_lookup_slot),
      .cpl_pending      (cpl_lookup_pending),
      .cpl_gen_bits     (cpl_lookup_gen_bits),
      .cpl_ctx          (cpl_lookup_ctx),
      .cpl_first        (cpl_lookup_first),
      .cpl_end_line     (cpl_lookup_end_line),
      .cpl_next_line    (cpl_lookup_next_line),
      .cpl_to_buffer    (cpl_lookup_to_buffer),
      .cpl_dword        (cpl_lookup_dword),
      .cpl_low_addr     (cpl_lookup_low_addr),
      .advance_valid    (advance_valid),
      .advance_slot     (advance_slot),
      .advance_next_line(advance_next_line),
      .advance_low_addr (advance_low_addr),
      .sweep_slot       (sweep_lookup_slot),
      .sweep_pending    (sweep_lookup_pending),
      .sweep_sent       (sweep_lookup_sent),
      .sweep_quarantined(sweep_lookup_quarantined),
      .sweep_malformed  (sweep_lookup_malformed),
      .sweep_restamp    (sweep_lookup_restamp),
      .sweep_gen_bits   (sweep_lookup_gen_bits),
      .sweep_ctx        (sweep_lookup_ctx),
      .sweep_first      (sweep_lookup_first),
      .sweep_table      (sweep_lookup_table),
      .end_valid        (end_valid),
      .end_slot         (end_slot),
      .end_malformed    (end_malformed),
      .end_stamped      (end_stamped),
      .end_table        (end_table),
      .timeout_valid    (timeout_valid),
      .timeout_slot     (timeout_slot),
      .release_valid    (release_valid),
      .release_slot     (release_slot),
      .restamp_valid    (restamp_valid),
      .restamp_slot     (restamp_slot)
  );

  assign malformed_end = end_valid && end_malformed;

  ukv_rd_sweep u_sweep (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .timeout           (cfg.cfg.cpl_timeout),
      .now               (now),
      .alloc_valid       (alloc_valid),
      .alloc_slot        (alloc_slot),
      .sent_valid        (sent_accept),
      .sent_slot         (sent_slot),
      .mark_valid        (malformed_end),
      .mark_slot         (end_slot),
      .mark_stamped      (end_stamped),
      .lookup_slot       (sweep_lookup_slot),
      .lookup_pending    (sweep_lookup_pending),
      .lookup_sent       (sweep_lookup_sent),
      .lookup_quarantined(sweep_lookup_quarantined),
      .lookup_malformed  (sweep_lookup_malformed),
      .lookup_restamp    (sweep_lookup_restamp),
      .busy_valid        (busy_valid),
      .busy_slot         (busy_slot),
      .log_busy          (cpl_error_valid),
      .timeout_valid     (timeout_valid),
      .timeout_slot      (timeout_slot),
      .release_valid     (release_valid),
      .release_slot      (release_slot),
      .restamp_valid     (restamp_valid),
      .restamp_slot      (restamp_slot)
  );

  ukv_rd_bound #(
      .TABLES(TABLES)
  ) u_bound (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .limit          (cfg.cfg.quarantine_max),
      .malformed_valid(malformed_end),
      .malformed_table(end_table),
      .timeout_valid  (timeout_valid),
      .timeout_table  (sweep_lookup_table),
      .release_valid  (release_valid),
      .release_table  (sweep_lookup_table),
      .at_bound       (table_bound)
  );

  ukv_rd_cmdstate u_cmdstate (
      .clk               (clk),
      .rst_n             (unit_rst_n),
      .accept_valid      (accept_valid),
      .accept_ctx        (accept_ctx),
      .accept_refused    (accept_refused),
      .accept_kind       (accept_kind),
      .accept_meta       (accept_meta),
      .accept_requests   (accept_requests),
      .accept_next_line  (accept_next_line),
      .cpl_valid         (state_valid),
      .cpl_ctx           (state_ctx),
      .cpl_line0         (state_line0),
      .cpl_end           (state_end),
      .cpl_first         (state_first),
      .cpl_error         (state_error),
      .cpl_malformed     (state_malformed),
      .cpl_last          (state_last),
      .cpl_status        (state_status),
      .cpl_kind          (state_kind),
      .cpl_meta          (state_meta),
      .timeout_valid     (timeout_valid),
      .timeout_ctx       (sweep_lookup_ctx),
      .timeout_first     (sweep_lookup_first),
      .follow_pick_valid (follow_pick_valid),
      .follow_pick_ctx   (follow_pick_ctx),
      .follow_take       (follow_take),
      .follow_lookup_ctx (follow_lookup_ctx),
      .follow_next_line  (follow_next_line),
      .follow_issued     (follow_issued),
      .follow_issued_ctx (follow_issued_ctx),
      .follow_refused    (follow_refused),
      .follow_refused_ctx(follow_refused_ctx),
      .done_pick_valid   (done_pick_valid),
      .done_pick_ctx     (done_pick_ctx),
      .done_take         (done_take),
      .done_kind         (done_kind),
      .done_meta         (done_meta),
      .done_status       (done_status)
  );

  ukv_rd_place u_place (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .port_rst_n       (rst_n),
      .cpl              (cpl),
      .lookup_slot      (cpl_lookup_slot),
      .lookup_pending   (cpl_lookup_pending),
      .lookup_gen_bits  (cpl_lookup_gen_bits),
      .lookup_ctx       (cpl_lookup_ctx),
      .lookup_first     (cpl_lookup_first),
      .lookup_end_line  (cpl_lookup_end_line),
      .lookup_next_line (cpl_lookup_next_line),
      .lookup_to_buffer (cpl_lookup_to_buffer),
      .lookup_dword     (cpl_lookup_dword),
      .lookup_low_addr  (cpl_lookup_low_addr),
      .advance_valid    (advance_valid),
      .advance_slot     (advance_slot),
      .advance_next_line(advance_next_line),
      .advance_low_addr (advance_low_addr),
      .busy_valid       (busy_valid),
      .busy_slot        (busy_slot),
      .end_valid        (end_valid),
      .end_slot         (end_slot),
      .end_malformed    (end_malformed),
      .state_valid      (state_valid),
      .state_ctx        (state_ctx),
      .state_line0      (state_line0),
      .state_end        (state_end),
      .state_first      (state_first),
      .state_error      (state_error),
      .state_malformed  (state_malformed),
      .state_last       (state_last),
      .state_status     (state_status),
      .state_kind       (state_kind),
      .state_meta       (state_meta),
      .done_pick_valid  (done_pick_valid),
      .done_pick_ctx    (done_pick_ctx),
      .done_take        (done_take),
      .done_kind        (done_kind),
      .done_meta        (done_meta),
      .done_status      (done_status),
      .write_valid      (write_valid),
      .write_banks      (write_banks),
      .write_ctx        (write_ctx),
      .write_line       (write_line),
      .write_data       (write_data),
      .error_valid      (cpl_error_valid),
      .error_malformed  (cpl_error_malformed),
      .error_slot       (cpl_error_slot),
      .error_tag        (cpl_error_tag),
      .stale_valid      (stale_valid),
      .rdval            (rdval)
  );

  ukv_rd_buf #(
      .PUT_EN(PUT_EN)
  ) u_buf (
      .clk       (clk),
      .rst_n     (unit_rst_n),
      .port_rst_n(rst_n),
      .cpl_valid (write_valid),
      .cpl_banks (write_banks),
      .cpl_ctx   (write_ctx),
      .cpl_line  (write_line),
      .cpl_data  (write_data),
      .stage     (stage),
      .copy_wr   (copy_wr),
      .value_rd  (value_rd),
      .image_rd  (image_rd)
  );

  // Log one error per cycle with completion errors first. A timeout that loses the port is
  // skipped by the sweep and found again on its next round.
  assign log_valid = cpl_error_valid || timeout_valid;
  assign log_slot  = cpl_error_valid ? cpl_error_slot : timeout_slot;

  always_comb begin
    log_entry = '0;
    log_entry.code = !cpl_error_valid ? ERR_CPL_TIMEOUT :
        cpl_error_malformed ? ERR_CPL_MALFORMED : ERR_CPL_STATUS;
    log_entry.info = 32'(cpl_error_valid ? cpl_error_tag : {sweep_lookup_gen_bits, timeout_slot});
  end

  // Read the request address of the slot
  ukv_ram_1r1w #(
      .DEPTH(NUM_READ_SLOTS),
      .WIDTH(ADDR_W)
  ) u_addr (
      .clk  (clk),
      .we   (alloc_valid),
      .waddr(alloc_slot),
      .wdata(alloc_addr),
      .re   (log_valid),
      .raddr(log_slot),
      .rdata(log_addr)
  );

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      log_pending   <= 1'b0;
      evt.err_valid <= 1'b0;
    end else begin
      log_pending   <= log_valid;
      evt.err_valid <= log_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (log_valid) begin
      log_pending_entry <= log_entry;
    end
    if (log_pending) begin
      evt.err      <= log_pending_entry;
      evt.err.addr <= log_addr;
    end
  end

  // Count events
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      evt.stat_inc <= '0;
    end else begin
      evt.stat_inc                     <= '0;
      evt.stat_inc[STAT_CPL_TIMEOUT]   <= timeout_valid;
      evt.stat_inc[STAT_CPL_ERROR]     <= cpl_error_valid && !cpl_error_malformed;
      evt.stat_inc[STAT_CPL_MALFORMED] <= cpl_error_valid && cpl_error_malformed;
      evt.stat_inc[STAT_CPL_STALE]     <= stale_valid;
      evt.stat_inc[STAT_READ_REFUSED]  <= (accept_valid && accept_refused) || follow_refused;
    end
  end

  assign evt.inflight_inc       = 1'b0;
  assign evt.inflight_inc_table = '0;
  assign evt.inflight_dec       = 1'b0;
  assign evt.inflight_dec_table = '0;

endmodule
