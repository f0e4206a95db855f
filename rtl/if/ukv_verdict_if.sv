// Validator verdicts to the context table

interface ukv_verdict_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic     valid;
  verdict_t verdict;

  modport src(output valid, output verdict);
  modport dst(input valid, input verdict);
  modport mon(input valid, input verdict);

endinterface
