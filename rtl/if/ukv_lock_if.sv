// Lock commands and lock events

interface ukv_lock_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Neither direction has a ready: each context has one command in flight
  logic      cmd_valid;
  lock_cmd_t cmd;
  logic      evt_valid;
  lock_evt_t evt;

  modport ctx(output cmd_valid, output cmd, input evt_valid, input evt);
  modport lock(input cmd_valid, input cmd, output evt_valid, output evt);
  modport mon(input cmd_valid, input cmd, input evt_valid, input evt);

endinterface
