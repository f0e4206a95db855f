// Read data and command status to the validator

interface ukv_rdval_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // No ready: the validator takes one message every cycle
  logic    valid;
  rd_val_t msg;

  modport src(output valid, output msg);
  modport dst(input valid, input msg);
  modport mon(input valid, input msg);

endinterface
