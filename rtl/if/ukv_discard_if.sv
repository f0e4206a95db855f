// Lock CAS cancels and their discards in the transmit queue

interface ukv_discard_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // One cancel bit per lock slot, one notice per CAS removed without being sent
  logic [NUM_LOCK_SLOTS-1:0] cancel;
  logic                      valid;
  logic [         TAG_W-1:0] tag;

  modport lock(output cancel, input valid, input tag);
  modport txq(input cancel, output valid, output tag);
  modport mon(input cancel, input valid, input tag);

endinterface
