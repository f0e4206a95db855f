// Lock slot ownership formal harness

module ukv_lock_formal
  import ukv_pkg::*;
#(
    parameter  int unsigned USERS  = 3,
    localparam int unsigned USER_W = $clog2(USERS),
    localparam int unsigned OBJ_W  = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic     [       2:0] cpl_timeout,
    input logic     [       3:0] lease,
    input logic     [       1:0] backoff_base,
    input logic     [       1:0] backoff_max,
    input logic                  cmd_valid,
    input logic     [USER_W-1:0] cmd_user,
    input lock_op_e              cmd_op,
    input logic                  cmd_conditional,
    input logic     [       0:0] cmd_table,
    input logic     [ OBJ_W-1:0] cmd_object,
    input logic     [       1:0] cmd_version,
    input logic     [       3:0] cmd_deadline,
    input logic                  tx_ready,
    input logic                  sent_valid,
    input logic     [     TAG_W-1:0] sent_tag,
    input logic                  discard_valid,
    input logic     [     TAG_W-1:0] discard_tag,
    input logic                  cpl_valid,
    input logic     [     TAG_W-1:0] cpl_tag,
    input logic                  cpl_malformed,
    input logic                  cpl_lower_high,
    input cpl_status_e           cpl_status,
    input logic     [       1:0] cpl_value,
    input logic                  done_valid,
    input logic     [USER_W-1:0] done_user,
    input logic                  done_skipped
);

  localparam int unsigned SLOTS = NUM_LOCK_SLOTS;

  typedef enum logic [1:0] {
    USER_NONE,
    USER_WAIT,
    USER_HELD,
    USER_OWNED
  } user_state_e;

  // Design under proof
  ukv_cfg_if     cfg (.clk(clk), .rst_n(rst_n));
  ukv_lock_if    lock (.clk(clk), .rst_n(rst_n));
  ukv_txreq_if   txreq (.clk(clk), .rst_n(rst_n));
  ukv_sent_if    sent (.clk(clk), .rst_n(rst_n));
  ukv_discard_if discard (.clk(clk), .rst_n(rst_n));
  ukv_cpl_if     cpl (.clk(clk), .rst_n(rst_n));
  ukv_wrcmd_if   wrcmd (.clk(clk), .rst_n(rst_n));
  ukv_lockrec_if lockrec (.clk(clk), .rst_n(rst_n));
  ukv_event_if   evt (.clk(clk), .rst_n(rst_n));

  ukv_lock u_lock (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .lock   (lock),
      .txreq  (txreq),
      .sent   (sent),
      .discard(discard),
      .cpl    (cpl),
      .wrcmd  (wrcmd),
      .lockrec(lockrec),
      .evt    (evt)
  );

  // Drive the command, link and write engine sides
  lock_cmd_t cmd;

  always_comb begin
    cmd = '0;
    cmd.ctx = CTX_W'(cmd_user);
    cmd.op = cmd_op;
    cmd.is_put = cmd_conditional;
    cmd.conditional = cmd_conditional;
    cmd.table_id = TABLE_W'(cmd_table);
    cmd.line_addr = LINE_ADDR_W'(cmd_object);
    cmd.version = VERSION_W'(cmd_version);
    cmd.deadline = STAMP_W'(cmd_deadline);
  end

  // Keep the timers short so that timeouts and lease ends are reached
  always_comb begin
    cfg.cfg = '0;
    cfg.cfg.cpl_timeout = 32'(cpl_timeout);
    cfg.cfg.lease = 32'(lease);
    cfg.cfg.backoff_base = 16'(backoff_base);
    cfg.cfg.backoff_max = 4'(backoff_max);
  end

  assign lock.cmd_valid = cmd_valid;
  assign lock.cmd = cmd;
  assign txreq.ready = tx_ready;
  assign sent.valid = sent_valid;
  assign sent.tag = sent_tag;
  assign discard.valid = discard_valid;
  assign discard.tag = discard_tag;
  assign cpl.valid = cpl_valid;
  assign cpl.sop = 1'b1;
  assign cpl.eop = 1'b1;
  assign cpl.be = '0;
  assign cpl.data = DATA_W'(cpl_value);

  // Form a CAS completion of one dword, or a malformed one of none
  always_comb begin
    cpl.hdr = '0;
    cpl.hdr.ttype = TLP_CPLD;
    cpl.hdr.tag = cpl_tag;
    cpl.hdr.cpl_status = cpl_status;
    cpl.hdr.len_dw = cpl_malformed ? 10'd0 : 10'd1;
    cpl.hdr.byte_count = 12'd4;
    cpl.hdr.lower_addr = {cpl_lower_high, 6'd0};
  end

  assign wrcmd.done_valid = done_valid;
  assign wrcmd.done_ctx = CTX_W'(done_user);
  assign wrcmd.done_skipped = done_skipped;

  // Start with the two cycles of reset that the unit needs
  logic first_done = 1'b0;
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    first_done <= 1'b1;
    started    <= first_done;
  end

  // Follow each context as the context table sees it
  user_state_e [USERS-1:0]            user_state;
  lock_op_e    [USERS-1:0]            user_op;
  logic        [USERS-1:0][OBJ_W:0]   user_object;
  logic        [USERS-1:0][      3:0] user_deadline;
  logic        [USERS-1:0]            user_write;
  logic        [USERS-1:0]            user_claim;
  logic                               evt_mine;
  logic        [USER_W-1:0]           evt_user;

  assign evt_user = USER_W'(lock.evt.ctx);
  assign evt_mine = lock.evt_valid && lock.evt.ctx < CTX_W'(USERS);

  always_comb begin
    for (int user = 0; user < USERS; user++) begin
      user_claim[user] = user_state[user] == USER_WAIT || user_state[user] == USER_HELD;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      user_state <= {USERS{USER_NONE}};
      user_write <= '0;
    end else begin
      if (evt_mine) begin
        case (lock.evt.evt)
          LE_GRANTED: user_state[evt_user] <= USER_HELD;
          LE_CHANGED: user_state[evt_user] <= USER_OWNED;
          LE_RELEASED: begin
            user_state[evt_user] <= (user_op[evt_user] == LK_RESTART) ? USER_OWNED : USER_NONE;
          end
          default: user_state[evt_user] <= USER_NONE;
        endcase
      end
      if (cmd_valid) begin
        user_state[cmd_user] <= (cmd_op == LK_FINISH) ? USER_NONE : USER_WAIT;
        user_op[cmd_user] <= cmd_op;
        if (cmd_op == LK_ACQUIRE) begin
          user_object[cmd_user] <= {cmd_table, cmd_object};
          user_deadline[cmd_user] <= cmd_deadline;
        end
      end
      if (wrcmd.cmd_valid) begin
        user_write[USER_W'(wrcmd.cmd.ctx)] <= 1'b1;
      end
      if (done_valid) begin
        user_write[done_user] <= 1'b0;
      end
    end
  end

  // Environment: each context has one command in flight and sends only what its state allows,
  // never acquires an object that another context holds or waits for, and acquires again after
  // a restart or LE_CHANGED with its first deadline. The write engine reports only writes it was given, and
  // the transmit queue discards only CASes whose slot it sees cancelled
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (cmd_valid) begin
      assume (cmd_user < USER_W'(USERS));
      assume (!(evt_mine && evt_user == cmd_user));
      case (user_state[cmd_user])
        USER_NONE: assume (cmd_op == LK_ACQUIRE);
        USER_HELD: assume (cmd_op inside {LK_RELEASE, LK_RESTART, LK_FINISH, LK_RETRY});
        USER_OWNED: begin
          assume (cmd_op inside {LK_ACQUIRE, LK_RELEASE, LK_FINISH});
          assume (cmd_deadline == user_deadline[cmd_user]);
        end
        default: assume (1'b0);
      endcase
      if (cmd_op == LK_ACQUIRE) begin
        for (int user = 0; user < USERS; user++) begin
          if (USER_W'(user) != cmd_user) begin
            assume (!(user_claim[user] && user_object[user] == {cmd_table, cmd_object}));
          end
        end
      end
    end
    if (done_valid) begin
      assume (done_user < USER_W'(USERS) && user_write[done_user]);
    end
    if (discard_valid) begin
      assume (u_lock.slot_cancel[discard_tag[LOCK_SLOT_W-1:0]]);
    end
  end

  // Slots that hold or wait for their object, all but a slot kept after a restart
  logic [SLOTS-1:0] holding;

  assign holding = u_lock.slot_owned & ~(u_lock.slot_cmd_ready & ~u_lock.slot_held);

  // Properties
  always_comb begin
    if (started && rst_n) begin
      for (int first = 0; first < SLOTS; first++) begin
        for (int second = first + 1; second < SLOTS; second++) begin
          // A context owns at most one slot
          if (u_lock.slot_owned[first] && u_lock.slot_owned[second]) begin
            assert (u_lock.slot_owner[first] != u_lock.slot_owner[second]);
          end

          // An object is held by at most one slot
          if (holding[first] && holding[second]) begin
            assert (u_lock.slot_cas_line_addr[first] != u_lock.slot_cas_line_addr[second] ||
                    u_lock.slot_table[first] != u_lock.slot_table[second]);
          end
        end

        // A held lock record names a slot that holds its object, never one kept without the lock
        if (lockrec.hold[first].valid) begin
          assert (holding[first] && lockrec.hold[first].ctx == u_lock.slot_owner[first]);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (holding[0] && holding[1] && user_state[0] == USER_HELD);
      cover (evt_mine && lock.evt.evt == LE_ERROR && holding != '0);
      cover (evt_mine && lock.evt.evt == LE_EXPIRED && holding != '0);
      cover (evt_mine && lock.evt.evt == LE_CHANGED && holding != '0);
    end
  end

endmodule
