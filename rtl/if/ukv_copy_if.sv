// Cache copy requests
interface ukv_copy_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  // No ready: the cache queues one request per context
  logic      valid;
  copy_cmd_t cmd;
  modport ctx(output valid, output cmd);
  modport cache(input valid, input cmd);
  modport mon(input valid, input cmd);
endinterface
