// Lock slot lifetime checks

module ukv_lock_slot_chk
  import ukv_pkg::*;
(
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
    input logic               evt_expired
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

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

bind ukv_lock_slot ukv_lock_slot_chk u_lock_slot_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .stamp       (stamp),
    .deadline    (deadline),
    .overdue     (overdue),
    .cancel      (cancel),
    .free        (free),
    .take_alloc  (take_alloc),
    .cmd_acquire (cmd_valid && cmd.op == LK_ACQUIRE),
    .cmd_deadline(cmd.deadline),
    .cas_accept  (cas_accept),
    .cas_sent    (cas_sent),
    .discard     (discard),
    .wr_done     (wr_done),
    .wr_skipped  (wr_skipped),
    .in_refuse   (state inside {SLOT_CAS_REQ, SLOT_BACKOFF_CALC, SLOT_BACKOFF}),
    .in_cas_out  (state == SLOT_CAS_OUT),
    .in_cas_wait (state == SLOT_CAS_WAIT),
    .in_owned    (state == SLOT_OWNED),
    .in_wr_wait  (state == SLOT_WR_WAIT),
    .in_event    (state == SLOT_EVENT),
    .evt_expired (evt_kind == LE_EXPIRED)
);
