// Lock slots

module ukv_lock
  import ukv_pkg::*;
#(
    parameter bit          PUT_EN = 1'b1,
    parameter bit          IDO_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic               clk,
    input logic               rst_n,
          ukv_cfg_if.unit     cfg,
          ukv_lock_if.lock    lock,
          ukv_txreq_if.src    txreq,
          ukv_sent_if.dst     sent,
          ukv_discard_if.lock discard,
          ukv_cpl_if.dst      cpl,
          ukv_wrcmd_if.lock   wrcmd,
          ukv_lockrec_if.lock lockrec,
          ukv_event_if.src    evt
);

  localparam int unsigned SLOTS = NUM_LOCK_SLOTS;
  localparam int unsigned SLOT_W = LOCK_SLOT_W;
  localparam int unsigned CMD_W = $bits(lock_cmd_t);
  localparam int unsigned CAS_LEN_DW = 2;
  localparam int unsigned CAS_CPL_LEN_DW = 1;
  localparam int unsigned CAS_CPL_BYTES = 4;
  localparam logic [BE_W-1:0] CAS_BE = BE_W'(8'hFF);
  localparam logic [31:0] LFSR_TAPS = 32'h8020_0003;

  // Round-robin pick, starting at the slot after the last one served
  // The lowest request above the last slot wins, else the lowest request. Both are fixed-index
  // priority encoders, which keeps the pick shallow.
  function automatic logic [SLOT_W-1:0] rr_pick(input logic [SLOTS-1:0] req,
                                                input logic [SLOT_W-1:0] last);
    logic [ SLOTS-1:0] after;
    logic [SLOT_W-1:0] pick_after;
    logic [SLOT_W-1:0] pick_any;
    after = req & ~((SLOTS'(2) << last) - SLOTS'(1));
    pick_after = last;
    pick_any = last;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (after[slot]) begin
        pick_after = SLOT_W'(slot);
      end
      if (req[slot]) begin
        pick_any = SLOT_W'(slot);
      end
    end
    return (|after) ? pick_after : pick_any;
  endfunction

  // Reset the unit from a registered copy of rst_n, so that the port drives only the gates that
  // hold the valids low
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // Slot signals
  logic      [  SLOTS-1:0]                  slot_alloc;
  logic      [  SLOTS-1:0]                  slot_cmd_valid;
  logic      [  SLOTS-1:0]                  slot_cmd_ready;
  logic      [  SLOTS-1:0]                  slot_held;
  logic      [  SLOTS-1:0]                  slot_free;
  logic      [  SLOTS-1:0]                  slot_owned;
  logic      [  SLOTS-1:0][      CTX_W-1:0] slot_owner;
  logic      [  SLOTS-1:0][    STAMP_W-1:0] slot_deadline;
  logic      [  SLOTS-1:0]                  slot_overdue;
  logic      [  SLOTS-1:0]                  slot_overdue_next;
  logic      [  SLOTS-1:0]                  slot_cas_req;
  logic      [  SLOTS-1:0][LINE_ADDR_W-1:0] slot_cas_line_addr;
  logic      [  SLOTS-1:0][  VERSION_W-1:0] slot_cas_version;
  // The one-table build reads no table from the slots
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  SLOTS-1:0][    TABLE_W-1:0] slot_table;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  SLOTS-1:0][ LOCK_GEN_W-1:0] slot_gen;
  logic      [  SLOTS-1:0]                  slot_cas_load;
  logic      [  SLOTS-1:0]                  slot_cas_accept;
  logic      [  SLOTS-1:0]                  slot_cas_wait;
  logic      [  SLOTS-1:0]                  slot_cancel;
  logic      [  SLOTS-1:0]                  slot_sent;
  logic      [  SLOTS-1:0]                  slot_discard;
  logic      [  SLOTS-1:0]                  slot_cas_sent;
  logic      [  SLOTS-1:0]                  slot_cpl_valid;
  logic      [  SLOTS-1:0]                  slot_cas_failed;
  logic      [  SLOTS-1:0]                  slot_backoff_start;
  logic      [  SLOTS-1:0][            3:0] slot_backoff_attempt;
  logic      [  SLOTS-1:0]                  slot_backoff_valid;
  logic      [  SLOTS-1:0]                  slot_wr_req;
  wr_cmd_t   [  SLOTS-1:0]                  slot_wr_cmd;
  logic      [  SLOTS-1:0]                  slot_wr_load;
  logic      [  SLOTS-1:0]                  slot_wr_wait;
  logic      [  SLOTS-1:0]                  slot_wr_done;
  logic      [  SLOTS-1:0]                  slot_evt_req;
  lock_evt_t [  SLOTS-1:0]                  slot_evt;
  logic      [  SLOTS-1:0]                  slot_evt_load;
  logic      [  SLOTS-1:0]                  slot_err_req;
  err_code_e [  SLOTS-1:0]                  slot_err_code;
  logic      [  SLOTS-1:0]                  slot_err_load;

  // Stamp and random source
  logic      [STAMP_W-1:0]                  stamp;
  logic      [       31:0]                  lfsr;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      stamp <= '0;
      lfsr  <= 32'h1;
    end else begin
      stamp <= stamp + 1'b1;
      lfsr  <= lfsr[0] ? ((lfsr >> 1) ^ LFSR_TAPS) : (lfsr >> 1);
    end
  end

  assign lockrec.stamp = stamp;
  assign wrcmd.stamp   = stamp;

  // Stage the incoming command
  logic      cmd_valid_q;
  lock_cmd_t cmd_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      cmd_valid_q <= 1'b0;
    end else begin
      cmd_valid_q <= lock.cmd_valid;
    end
  end

  always_ff @(posedge clk) begin
    cmd_q <= lock.cmd;
  end

  // Find the slot the context already owns
  logic [SLOTS-1:0] owner_hit;
  logic             owner_found;
  logic             queue_push;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      owner_hit[slot] = slot_owned[slot] && (slot_owner[slot] == cmd_q.ctx);
    end
  end

  assign owner_found = |owner_hit;
  assign slot_cmd_valid = (cmd_valid_q && owner_found) ? owner_hit : '0;
  assign queue_push = cmd_valid_q && !owner_found && (cmd_q.op == LK_ACQUIRE);

  // Queue first acquires until a slot is free
  logic                          queue_valid;
  logic      [        CMD_W-1:0] queue_data;
  lock_cmd_t                     queue_cmd;
  logic                          queue_pop;
  logic      [       SLOT_W-1:0] free_pick;
  logic                          free_any;
  logic      [$clog2(NUM_CTX):0] queue_count;

  ukv_fifo #(
      .DEPTH(NUM_CTX),
      .WIDTH(CMD_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (unit_rst_n),
      .push      (queue_push),
      .push_data (cmd_q),
      .pop       (queue_pop),
      .head_valid(queue_valid),
      .head_data (queue_data),
      .count     (queue_count)
  );

  assign queue_cmd = queue_data;

  always_comb begin
    free_pick = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (slot_free[slot]) begin
        free_pick = SLOT_W'(slot);
      end
    end
  end

  assign free_any   = |slot_free;
  assign queue_pop  = queue_valid && free_any;
  assign slot_alloc = queue_pop ? (SLOTS'(1) << free_pick) : '0;

  // Pick the next CAS a cycle ahead of its build
  // The picked slot keeps its fields in SLOT_CAS_OUT, so the build reads them a cycle later and
  // the round-robin pick stays out of the data select.
  logic              pick_valid_q;
  logic [SLOT_W-1:0] pick_slot_q;
  logic [SLOT_W-1:0] cas_last;
  logic [SLOT_W-1:0] cas_pick;
  logic              pick_load;
  logic              pick_overdue;
  logic              pick_drop;
  logic              tx_valid_q;
  logic              tx_overdue_q;
  logic [SLOT_W-1:0] tx_slot_q;
  logic              tx_offer;
  logic              tx_load;
  logic              tx_accept;
  logic              tx_drop;

  // Drop the CAS of an overdue slot from either register, in the cycle the slot gives it up.
  // The transmit queue never takes it, and a withdrawn valid is allowed only with the slot's
  // cancel bit set.
  assign pick_overdue = slot_overdue[pick_slot_q];
  assign pick_drop = pick_valid_q && pick_overdue;
  assign tx_drop = tx_valid_q && tx_overdue_q;
  assign tx_offer = tx_valid_q && !tx_overdue_q;

  assign cas_pick = rr_pick(slot_cas_req, cas_last);
  assign tx_accept = tx_offer && txreq.ready;
  assign tx_load = pick_valid_q && !pick_overdue && (!tx_valid_q || tx_overdue_q || txreq.ready);
  assign pick_load = (|slot_cas_req) && (!pick_valid_q || pick_drop || tx_load);
  assign slot_cas_load = pick_load ? (SLOTS'(1) << cas_pick) : '0;
  assign slot_cas_accept = tx_accept ? (SLOTS'(1) << tx_slot_q) : '0;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      pick_valid_q <= 1'b0;
      cas_last     <= '1;
    end else if (pick_load) begin
      pick_valid_q <= 1'b1;
      cas_last     <= cas_pick;
    end else if (tx_load || pick_drop) begin
      pick_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_load) begin
      pick_slot_q <= cas_pick;
    end
  end

  // Table settings of the picked slot
  // A CAS needs only the requester ID and the IDO enable of its table
  /* verilator lint_off UNUSEDSIGNAL */
  table_cfg_t cas_table_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       cas_ido;

  if (TABLES > 1) begin : g_cas_table
    assign cas_table_cfg = cfg.cfg.tables[slot_table[pick_slot_q]];
  end else begin : g_cas_one_table
    assign cas_table_cfg = cfg.cfg.tables[0];
  end

  if (IDO_EN) begin : g_cas_ido
    assign cas_ido = cas_table_cfg.ido_enable;
  end else begin : g_cas_no_ido
    assign cas_ido = 1'b0;
  end

  // Build the CAS, compare value in lanes 0..3 and swap value in lanes 4..7
  tlp_hdr_t                 cas_hdr;
  logic     [VERSION_W-1:0] cas_compare;
  tlp_hdr_t                 tx_hdr_q;
  logic     [   DATA_W-1:0] tx_data_q;

  assign cas_compare = slot_cas_version[pick_slot_q];

  always_comb begin
    cas_hdr            = '0;
    cas_hdr.ttype      = TLP_CAS;
    cas_hdr.addr       = ADDR_W'({slot_cas_line_addr[pick_slot_q], LINE_SHIFT'(0)});
    cas_hdr.len_dw     = 10'(CAS_LEN_DW);
    cas_hdr.first_be   = 4'hF;
    cas_hdr.last_be    = 4'hF;
    cas_hdr.tag        = {TAG_LOCK, slot_gen[pick_slot_q], pick_slot_q};
    cas_hdr.req_id     = cas_table_cfg.req_id;
    cas_hdr.ido        = cas_ido;
    cas_hdr.cpl_status = CPL_SC;
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      tx_valid_q <= 1'b0;
    end else if (tx_load) begin
      tx_valid_q <= 1'b1;
    end else if (tx_accept || tx_drop) begin
      tx_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_load) begin
      tx_hdr_q  <= cas_hdr;
      tx_slot_q <= pick_slot_q;
      tx_data_q <= {(DATA_W - 2 * VERSION_W)'(0), cas_compare + 1'b1, cas_compare};
    end
  end

  // Follow the overdue flag of the slot in the CAS register, so that the valid needs no select
  logic [SLOT_W-1:0] tx_next_slot;

  assign tx_next_slot = tx_load ? pick_slot_q : tx_slot_q;

  always_ff @(posedge clk) begin
    tx_overdue_q <= slot_overdue_next[tx_next_slot];
  end

  assign txreq.valid = rst_n && tx_offer;
  assign txreq.sop = 1'b1;
  assign txreq.eop = 1'b1;
  assign txreq.hdr = tx_hdr_q;
  assign txreq.data = tx_data_q;
  assign txreq.be = CAS_BE;

  // Register send notices from the PCIe transmit stream
  logic             sent_valid_q;
  logic [TAG_W-1:0] sent_tag_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      sent_valid_q <= 1'b0;
    end else begin
      sent_valid_q <= sent.valid;
    end
  end

  always_ff @(posedge clk) begin
    sent_tag_q <= sent.tag;
  end

  // Start the timeout of the slot whose CAS carries the tag
  // Notices of memory reads share the bus and match no lock tag.
  logic [SLOT_W-1:0] sent_slot;
  logic              sent_match;

  assign sent_slot = sent_tag_q[SLOT_W-1:0];
  assign sent_match = sent_valid_q && (sent_tag_q[TAG_W-1-:2] == TAG_LOCK) &&
      slot_cas_wait[sent_slot] && !slot_cas_sent[sent_slot] &&
      (slot_gen[sent_slot] == sent_tag_q[SLOT_W+:LOCK_GEN_W]);
  assign slot_sent = sent_match ? (SLOTS'(1) << sent_slot) : '0;

  // Register discard notices from the transmit queue and end the slot's CAS
  logic              discard_valid_q;
  logic [ TAG_W-1:0] discard_tag_q;
  logic [SLOT_W-1:0] discard_slot;
  logic              discard_match;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      discard_valid_q <= 1'b0;
    end else begin
      discard_valid_q <= discard.valid;
    end
  end

  always_ff @(posedge clk) begin
    discard_tag_q <= discard.tag;
  end

  assign discard_slot = discard_tag_q[SLOT_W-1:0];
  assign discard_match = discard_valid_q && (discard_tag_q[TAG_W-1-:2] == TAG_LOCK) &&
      slot_cas_wait[discard_slot] && !slot_cas_sent[discard_slot] &&
      (slot_gen[discard_slot] == discard_tag_q[SLOT_W+:LOCK_GEN_W]);
  assign slot_discard = discard_match ? (SLOTS'(1) << discard_slot) : '0;

  // Gate the cancel bits with the copy alone
  // A discard in the first cycle of reset is undone when the transmit queue is reset a cycle
  // later, so the cancel bits need no load on rst_n.
  assign discard.cancel = unit_rst_n ? slot_cancel : '0;

  // Register the completion
  logic                      cpl_valid_q;
  logic      [    TAG_W-1:0] cpl_tag_q;
  logic                      cpl_error_q;
  logic      [VERSION_W-1:0] cpl_value_q;
  logic      [VERSION_W-1:0] cpl_value_next_q;
  tlp_type_e                 cpl_type_q;
  logic      [          9:0] cpl_len_q;
  logic      [         11:0] cpl_byte_count_q;
  logic      [          6:0] cpl_lower_addr_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= cpl.valid && cpl.sop;
    end
  end

  // The CAS address is line aligned, so the old value is in lanes 0..3. Its successor is added
  // here, so that the retry value of an unconditional CAS reaches the slots without an adder
  // behind the compare.
  always_ff @(posedge clk) begin
    cpl_tag_q        <= cpl.hdr.tag;
    cpl_error_q      <= cpl.hdr.cpl_status != CPL_SC;
    cpl_value_q      <= cpl.data[VERSION_W-1:0];
    cpl_value_next_q <= cpl.data[VERSION_W-1:0] + 1'b1;
    cpl_type_q       <= cpl.hdr.ttype;
    cpl_len_q        <= cpl.hdr.len_dw;
    cpl_byte_count_q <= cpl.hdr.byte_count;
    cpl_lower_addr_q <= cpl.hdr.lower_addr;
  end

  // Match the slot and its generation
  logic [SLOT_W-1:0] cpl_slot;
  logic              cpl_match;
  logic              cpl_stale;

  assign cpl_slot = cpl_tag_q[SLOT_W-1:0];
  assign cpl_match = (cpl_tag_q[TAG_W-1-:2] == TAG_LOCK) && slot_cas_wait[cpl_slot] &&
      (slot_gen[cpl_slot] == cpl_tag_q[SLOT_W+:LOCK_GEN_W]);
  assign cpl_stale = cpl_valid_q && !cpl_match;
  assign slot_cpl_valid = (cpl_valid_q && cpl_match) ? (SLOTS'(1) << cpl_slot) : '0;

  // Check the form of a successful completion
  // An error status is usually a Cpl without data, so it is checked ahead of the form and counted
  // as an error status only.
  logic [6:0] cas_lower_addr;
  logic       cpl_malformed;
  logic       cpl_failed;

  assign cas_lower_addr = {slot_cas_line_addr[cpl_slot][0], LINE_SHIFT'(0)};
  assign cpl_malformed = !cpl_error_q && ((cpl_type_q != TLP_CPLD) ||
      (cpl_len_q != 10'(CAS_CPL_LEN_DW)) || (cpl_byte_count_q != 12'(CAS_CPL_BYTES)) ||
      (cpl_lower_addr_q != cas_lower_addr));
  assign cpl_failed = cpl_error_q || cpl_malformed;

  // Backoff: (base << n) + (lfsr & ((base << n) - 1)), n = min(attempt - 1, max)
  // The subtraction wraps in four bits, so that the attempt of 0 that a slot sends from its
  // sixteenth odd result on gives n = max.
  logic              backoff1_valid;
  logic [SLOT_W-1:0] backoff1_slot;
  logic [       3:0] backoff1_attempt;
  logic [       3:0] backoff1_shift;
  logic [      31:0] backoff1_span;
  logic [      31:0] backoff1_mask;
  logic [      31:0] backoff1_jitter;
  logic [      16:0] backoff1_low_sum;
  logic [      31:0] base_minus_one;
  logic              backoff2_valid;
  logic [SLOT_W-1:0] backoff2_slot;
  logic              backoff2_carry;
  logic [      15:0] backoff2_low_delay;
  logic [      15:0] backoff2_high_span;
  logic [      15:0] backoff2_high_jitter;
  logic [      31:0] backoff2_delay;

  // Precompute base - 1 so the mask needs only shifts
  always_ff @(posedge clk) begin
    base_minus_one <= 32'(cfg.cfg.backoff_base) - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      backoff1_valid <= 1'b0;
      backoff2_valid <= 1'b0;
    end else begin
      backoff1_valid <= cpl_valid_q && cpl_match && slot_backoff_start[cpl_slot];
      backoff2_valid <= backoff1_valid;
    end
  end

  always_ff @(posedge clk) begin
    backoff1_slot        <= cpl_slot;
    backoff1_attempt     <= slot_backoff_attempt[cpl_slot];
    backoff2_slot        <= backoff1_slot;
    backoff2_carry       <= backoff1_low_sum[16];
    backoff2_low_delay   <= backoff1_low_sum[15:0];
    backoff2_high_span   <= backoff1_span[31:16];
    backoff2_high_jitter <= backoff1_jitter[31:16];
  end

  assign backoff1_shift = ((backoff1_attempt - 1'b1) < cfg.cfg.backoff_max) ?
      backoff1_attempt - 1'b1 : cfg.cfg.backoff_max;
  assign backoff1_span = 32'(cfg.cfg.backoff_base) << backoff1_shift;
  assign backoff1_mask = (base_minus_one << backoff1_shift) | ((32'd1 << backoff1_shift) - 1'b1);

  // Add the jitter in two halves, the lower one behind the shifts and the upper one with its carry
  // a stage later
  // Neither stage holds the whole carry chain, so neither the shift select nor the timer loads sit
  // at the end of a 32-bit adder.
  assign backoff1_jitter = lfsr & backoff1_mask;
  assign backoff1_low_sum = {1'b0, backoff1_span[15:0]} + {1'b0, backoff1_jitter[15:0]};
  assign backoff2_delay = {
    backoff2_high_span + backoff2_high_jitter + 16'(backoff2_carry), backoff2_low_delay
  };

  assign slot_backoff_valid = backoff2_valid ? (SLOTS'(1) << backoff2_slot) : '0;

  // Release commands to the write engine
  logic                 wr_valid_q;
  wr_cmd_t              wr_cmd_q;
  logic    [SLOT_W-1:0] wr_last;
  logic    [SLOT_W-1:0] wr_pick;

  assign wr_pick = rr_pick(slot_wr_req, wr_last);
  assign slot_wr_load = (|slot_wr_req) ? (SLOTS'(1) << wr_pick) : '0;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      wr_valid_q <= 1'b0;
      wr_last    <= '1;
    end else begin
      wr_valid_q <= |slot_wr_req;
      if (|slot_wr_req) begin
        wr_last <= wr_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    wr_cmd_q <= slot_wr_cmd[wr_pick];
  end

  assign wrcmd.cmd_valid = rst_n && wr_valid_q;
  assign wrcmd.cmd = wr_cmd_q;

  // Route the write done to the slot waiting for it
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_wr_done[slot] = wrcmd.done_valid && slot_wr_wait[slot] &&
          (slot_owner[slot] == wrcmd.done_ctx);
    end
  end

  // Lock events
  logic                   evt_valid_q;
  lock_evt_t              evt_q;
  logic      [SLOT_W-1:0] evt_last;
  logic      [SLOT_W-1:0] evt_pick;
  logic                   evt_busy_q;
  logic                   evt_changed_q;

  assign evt_pick = rr_pick(slot_evt_req, evt_last);
  assign slot_evt_load = (|slot_evt_req) ? (SLOTS'(1) << evt_pick) : '0;

  // Count LE_BUSY as a lease expiry and LE_CHANGED as a failed attempt of the request, as each
  // event leaves
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      evt_valid_q   <= 1'b0;
      evt_busy_q    <= 1'b0;
      evt_changed_q <= 1'b0;
      evt_last      <= '1;
    end else begin
      evt_valid_q   <= |slot_evt_req;
      evt_busy_q    <= (|slot_evt_req) && (slot_evt[evt_pick].evt == LE_BUSY);
      evt_changed_q <= PUT_EN && (|slot_evt_req) && (slot_evt[evt_pick].evt == LE_CHANGED);
      if (|slot_evt_req) begin
        evt_last <= evt_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    evt_q <= slot_evt[evt_pick];
  end

  assign lock.evt_valid = rst_n && evt_valid_q;
  assign lock.evt = evt_q;

  // Error reports, picked into a first register and formed in a second
  // The info word v+1 is added after the pick, so that the select carries no adder and the
  // timeout count needs no compare at the output.
  logic                        err_pick_valid_q;
  err_code_e                   err_pick_code_q;
  logic      [LINE_ADDR_W-1:0] err_pick_line_q;
  logic      [  VERSION_W-1:0] err_pick_version_q;
  logic                        err_valid_q;
  err_t                        err_q;
  logic                        err_timeout_q;
  logic      [     SLOT_W-1:0] err_last;
  logic      [     SLOT_W-1:0] err_pick;

  assign err_pick = rr_pick(slot_err_req, err_last);
  assign slot_err_load = (|slot_err_req) ? (SLOTS'(1) << err_pick) : '0;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      err_pick_valid_q <= 1'b0;
      err_valid_q      <= 1'b0;
      err_timeout_q    <= 1'b0;
      err_last         <= '1;
    end else begin
      err_pick_valid_q <= |slot_err_req;
      err_valid_q      <= err_pick_valid_q;
      err_timeout_q    <= err_pick_valid_q && (err_pick_code_q == ERR_CAS_TIMEOUT);
      if (|slot_err_req) begin
        err_last <= err_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    err_pick_code_q    <= slot_err_code[err_pick];
    err_pick_line_q    <= slot_cas_line_addr[err_pick];
    err_pick_version_q <= slot_cas_version[err_pick];
    err_q.code         <= err_pick_code_q;
    err_q.addr         <= ADDR_W'({err_pick_line_q, LINE_SHIFT'(0)});
    err_q.info         <= err_pick_version_q + 1'b1;
  end

  // Statistics
  logic stat_issued_q;
  logic stat_failed_q;
  logic stat_stale_q;
  logic stat_error_q;
  logic stat_malformed_q;

  // Count a CAS when the link core takes it, so that a discarded one is not counted
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      stat_issued_q <= 1'b0;
      stat_failed_q <= 1'b0;
      stat_stale_q  <= 1'b0;
    end else begin
      stat_issued_q <= sent_match;
      stat_failed_q <= |slot_cas_failed;
      stat_stale_q  <= cpl_stale;
    end
  end

  // Count a failed completion when it arrives, since the error report does not tell the two apart
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      stat_error_q     <= 1'b0;
      stat_malformed_q <= 1'b0;
    end else begin
      stat_error_q     <= cpl_valid_q && cpl_match && cpl_error_q;
      stat_malformed_q <= cpl_valid_q && cpl_match && cpl_malformed;
    end
  end

  // Gate the statistic pulses with the copy alone
  // A pulse in the first cycle of reset is undone when the statistics block is reset a cycle
  // later, so the pulses need no load on rst_n.
  always_comb begin
    evt.stat_inc = '0;
    evt.stat_inc[STAT_CAS_ISSUED] = unit_rst_n && stat_issued_q;
    evt.stat_inc[STAT_CAS_FAILED] = unit_rst_n && stat_failed_q;
    evt.stat_inc[STAT_LEASE_EXPIRED] = unit_rst_n && evt_busy_q;
    evt.stat_inc[STAT_ATTEMPT_FAIL] = unit_rst_n && evt_changed_q;
    evt.stat_inc[STAT_CPL_STALE] = unit_rst_n && stat_stale_q;
    evt.stat_inc[STAT_CPL_TIMEOUT] = unit_rst_n && err_timeout_q;
    evt.stat_inc[STAT_CPL_ERROR] = unit_rst_n && stat_error_q;
    evt.stat_inc[STAT_CPL_MALFORMED] = unit_rst_n && stat_malformed_q;
  end

  assign evt.err_valid = rst_n && err_valid_q;
  assign evt.err = err_q;
  assign evt.inflight_inc = 1'b0;
  assign evt.inflight_inc_table = '0;
  assign evt.inflight_dec = 1'b0;
  assign evt.inflight_dec_table = '0;

  // Slots
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    ukv_lock_slot #(
        .PUT_EN(PUT_EN),
        .TABLES(TABLES)
    ) u_slot (
        .clk            (clk),
        .rst_n          (unit_rst_n),
        .cpl_timeout    (cfg.cfg.cpl_timeout),
        .lease          (cfg.cfg.lease),
        .stamp          (stamp),
        .alloc          (slot_alloc[slot]),
        .alloc_cmd      (queue_cmd),
        .cmd_valid      (slot_cmd_valid[slot]),
        .cmd            (cmd_q),
        .cmd_ready      (slot_cmd_ready[slot]),
        .held           (slot_held[slot]),
        .free           (slot_free[slot]),
        .owned          (slot_owned[slot]),
        .owner          (slot_owner[slot]),
        .deadline       (slot_deadline[slot]),
        .overdue        (slot_overdue[slot]),
        .overdue_next   (slot_overdue_next[slot]),
        .cas_req        (slot_cas_req[slot]),
        .cas_line_addr  (slot_cas_line_addr[slot]),
        .cas_version    (slot_cas_version[slot]),
        .table_id       (slot_table[slot]),
        .gen            (slot_gen[slot]),
        .cas_load       (slot_cas_load[slot]),
        .cas_accept     (slot_cas_accept[slot]),
        .cas_wait       (slot_cas_wait[slot]),
        .cancel         (slot_cancel[slot]),
        .sent           (slot_sent[slot]),
        .discard        (slot_discard[slot]),
        .cas_sent       (slot_cas_sent[slot]),
        .cpl_valid      (slot_cpl_valid[slot]),
        .cpl_error      (cpl_failed),
        .cpl_value      (cpl_value_q),
        .cpl_value_next (cpl_value_next_q),
        .cas_failed     (slot_cas_failed[slot]),
        .backoff_start  (slot_backoff_start[slot]),
        .backoff_attempt(slot_backoff_attempt[slot]),
        .backoff_valid  (slot_backoff_valid[slot]),
        .backoff_delay  (backoff2_delay),
        .wr_req         (slot_wr_req[slot]),
        .wr_cmd         (slot_wr_cmd[slot]),
        .wr_load        (slot_wr_load[slot]),
        .wr_wait        (slot_wr_wait[slot]),
        .wr_done        (slot_wr_done[slot]),
        .wr_skipped     (wrcmd.done_skipped),
        .evt_req        (slot_evt_req[slot]),
        .evt            (slot_evt[slot]),
        .evt_load       (slot_evt_load[slot]),
        .err_req        (slot_err_req[slot]),
        .err_code       (slot_err_code[slot]),
        .err_load       (slot_err_load[slot]),
        .rec            (lockrec.rec[slot]),
        .hold           (lockrec.hold[slot])
    );
  end

endmodule
