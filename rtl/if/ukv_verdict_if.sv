// Validator verdicts to the context table

interface ukv_verdict_if
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic     valid;
  verdict_t verdict;

  modport src(output valid, output verdict);
  modport dst(input valid, input verdict);
  modport mon(input valid, input verdict);

endinterface
