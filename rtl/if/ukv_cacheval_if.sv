// Copy outcome and line 0 to the validator
interface ukv_cacheval_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  // Taken only on validator input cycles that the read engine leaves free
  logic      valid;
  logic      ready;
  copy_val_t msg;
  modport cache(output valid, output msg, input ready);
  modport val(input valid, input msg, output ready);
  modport mon(input valid, input msg, input ready);
endinterface
