// Read-only lock records for the validator

interface ukv_lockrec_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  lock_rec_t  [NUM_LOCK_SLOTS-1:0] rec;
  lock_hold_t [NUM_LOCK_SLOTS-1:0] hold;
  logic       [       STAMP_W-1:0] stamp;

  modport lock(output rec, output hold, output stamp);
  modport val(input rec, input hold, input stamp);
  modport mon(input rec, input hold, input stamp);

endinterface
