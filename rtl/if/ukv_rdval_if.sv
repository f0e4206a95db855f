// Read data and command status to the validator

interface ukv_rdval_if
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // No ready: the validator takes one message every cycle
  logic    valid;
  rd_val_t msg;

  modport src(output valid, output msg);
  modport dst(input valid, input msg);
  modport mon(input valid, input msg);

endinterface
