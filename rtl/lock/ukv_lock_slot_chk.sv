// Lock slot lifetime checks

module ukv_lock_slot_chk
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [STAMP_W-1:0] stamp,
    input logic [STAMP_W-1:0] deadline,
    input logic               overdue,
    input logic               cancel,
    input logic               free,
    input logic               take_alloc,
    input logic               cmd_acquire,
    input logic [STAMP_W-1:0] cmd_deadline,
    input logic               cas_accept,
    input logic               cas_sent,
    input logic               discard,
    input logic               wr_done,
    input logic               wr_skipped,
    input logic               in_refuse,
    input logic               in_cas_out,
    input logic               in_cas_wait,
    input logic               in_owned,
    input logic               in_wr_wait,
    input logic               in_event,
    input logic               evt_expired,

    // Conditional CAS loop
    input logic                   take_acquire,
    input logic [  VERSION_W-1:0] alloc_version,
    input logic [  VERSION_W-1:0] cmd_version,
    input logic                   conditional,
    input logic [  VERSION_W-1:0] version,
    input logic                   in_loop,
    input logic                   cas_load,
    input logic [            3:0] odd_count,
    input logic                   backoff_start,
    input logic [LINE_ADDR_W-1:0] cmd_line_addr,
    input logic                   cpl_valid,
    input logic                   cpl_error,
    input logic [  VERSION_W-1:0] cpl_value,
    input logic                   evt_changed,

    // Held lock record and DELETE release
    input logic                         in_held,
    input logic                         in_wr_req,
    input logic                         after_held,
    input lock_hold_t                   hold,
    input logic       [      CTX_W-1:0] owner,
    input logic       [LINE_ADDR_W-1:0] line_addr,
    input logic                         wr_load,
    input logic                         with_delete,
    input logic                         with_image
);

  // Check only after the first reset. The slot takes the unit's registered copy of the reset,
  // which is unknown at the first clock edge.
  logic reset_seen = 1'b0;
  logic active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign active = rst_n && reset_seen;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!active);

  // Compare the stamp with the deadline here, apart from the slot's own flag
  logic past_deadline;

  assign past_deadline = (deadline - stamp) >= (STAMP_W'(1) << (STAMP_W - 1));

  // Never hand a CAS to the transmit queue past the deadline
  a_accept_in_time :
  assert property (cas_accept |-> !past_deadline);

  // Keep the flag set from the cycle after the allocation on
  a_overdue_set :
  assert property (!free && !$past(take_alloc) && past_deadline |-> overdue);

  // A later acquire carries the deadline of the first
  a_acquire_deadline :
  assert property (in_owned && cmd_acquire |-> cmd_deadline == deadline);

  // Take a discard only for an unsent CAS whose cancel bit is set
  a_discard_cancel :
  assert property (discard |-> in_cas_wait && !cas_sent && cancel);

  a_cancel_unsent :
  assert property (cancel |-> overdue && (in_cas_out || (in_cas_wait && !cas_sent)));

  // Answer LE_EXPIRED only past the deadline, where a CAS would be handed over, where a CAS
  // was discarded, or after a release that skipped its image
  logic expired_allowed;
  logic event_entry;

  assign expired_allowed = (overdue && (in_refuse || in_cas_out || (in_owned && cmd_acquire))) ||
      (in_cas_wait && discard) || (in_wr_wait && wr_done && wr_skipped);

  always_ff @(posedge clk) begin
    event_entry <= !in_event;
  end

  a_expired_source :
  assert property (in_event && event_entry && evt_expired |-> $past(expired_allowed));

  // Keep the compare value of a conditional slot from its acquire through its CAS loop
  logic [VERSION_W-1:0] acquired;

  always_ff @(posedge clk) begin
    if (take_alloc) begin
      acquired <= alloc_version;
    end else if (take_acquire) begin
      acquired <= cmd_version;
    end
  end

  a_cond_compare_fixed :
  assert property (conditional && in_loop && !$past(
      take_alloc || take_acquire
  ) |-> version == acquired);

  // Count odd results from the first CAS on each object, holding the count at its top
  a_odd_count_kept :
  assert property (!$past(
      take_alloc || (take_acquire && cmd_line_addr != line_addr)
  ) |-> odd_count >= $past(
      odd_count
  ));

  a_odd_count_new_object :
  assert property ($past(take_acquire) && line_addr != $past(line_addr) |-> odd_count == '0);

  // Answer LE_CHANGED only for a conditional CAS that found another even version, and report it
  logic changed_allowed;

  assign changed_allowed = in_cas_wait && cpl_valid && !cpl_error && conditional &&
      !cpl_value[0] && (cpl_value != version);

  a_changed_source :
  assert property (in_event && event_entry && evt_changed |-> $past(changed_allowed));

  a_changed_version :
  assert property (in_event && event_entry && evt_changed |-> version == $past(cpl_value));

  // Mark the lock held from the grant until the release command leaves, with its object
  a_hold_while_held :
  assert property (hold.valid |-> in_held || in_wr_req || (in_event && after_held));

  a_hold_object :
  assert property (hold.valid |-> hold.ctx == owner && hold.line_addr == line_addr);

  a_hold_stable :
  assert property (hold.valid && $past(
      hold.valid
  ) |-> $stable(
      hold.line_addr
  ) && $stable(
      hold.ctx
  ));

  // Carry either the image or the DELETE writes, never both
  a_delete_no_image :
  assert property (wr_load |-> !(with_delete && with_image));

  if (PUT_EN) begin : g_put
    a_held_has_hold :
    assert property (in_held |-> hold.valid);
  end else begin : g_no_put
    a_no_conditional :
    assert property (!conditional && !evt_changed && !with_delete && hold == '0);
  end

  // Reach the conditional loop and the DELETE release
  c_cond_odd_retry :
  cover property (conditional && cas_load && odd_count != '0);

  c_changed :
  cover property (in_event && event_entry && evt_changed);

  // Back off with the odd-result count at its top
  c_odd_count_top :
  cover property (backoff_start && odd_count == '1);

  c_delete_release :
  cover property (wr_load && with_delete);

  // Reach every way to LE_EXPIRED
  c_refused :
  cover property (in_refuse && overdue);

  c_refused_acquire :
  cover property (in_owned && cmd_acquire && overdue);

  c_dropped :
  cover property (in_cas_out && overdue);

  c_discarded :
  cover property (discard);

  c_image_skipped :
  cover property (in_wr_wait && wr_done && wr_skipped);

endmodule

bind ukv_lock_slot ukv_lock_slot_chk #(
    .PUT_EN(PUT_EN)
) u_lock_slot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stamp(stamp),
    .deadline(deadline),
    .overdue(overdue),
    .cancel(cancel),
    .free(free),
    .take_alloc(take_alloc),
    .cmd_acquire(cmd_valid && cmd.op == LK_ACQUIRE),
    .cmd_deadline(cmd.deadline),
    .cas_accept(cas_accept),
    .cas_sent(cas_sent),
    .discard(discard),
    .wr_done(wr_done),
    .wr_skipped(wr_skipped),
    .in_refuse(state inside {SLOT_CAS_REQ, SLOT_BACKOFF_CALC, SLOT_BACKOFF}),
    .in_cas_out(state == SLOT_CAS_OUT),
    .in_cas_wait(state == SLOT_CAS_WAIT),
    .in_owned(state == SLOT_OWNED),
    .in_wr_wait(state == SLOT_WR_WAIT),
    .in_event(state == SLOT_EVENT),
    .evt_expired(evt_kind == LE_EXPIRED),
    .take_acquire(take_acquire),
    .alloc_version(alloc_cmd.version),
    .cmd_version(cmd.version),
    .conditional(conditional),
    .version(version),
    .in_loop(state inside {SLOT_CAS_REQ, SLOT_CAS_OUT, SLOT_CAS_WAIT, SLOT_BACKOFF_CALC, SLOT_BACKOFF}),
    .cas_load(cas_load),
    .odd_count(odd_count),
    .backoff_start(backoff_start),
    .cmd_line_addr(cmd.line_addr),
    .cpl_valid(cpl_valid),
    .cpl_error(cpl_error),
    .cpl_value(cpl_value),
    .evt_changed(evt_kind == LE_CHANGED),
    .in_held(state == SLOT_HELD),
    .in_wr_req(state == SLOT_WR_REQ),
    .after_held(after_evt == SLOT_HELD),
    .hold(hold),
    .owner(owner),
    .line_addr(line_addr),
    .wr_load(wr_load),
    .with_delete(with_delete),
    .with_image(with_image)
);
