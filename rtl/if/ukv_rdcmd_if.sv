// Read commands into the read engine

interface ukv_rdcmd_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // No ready: the read engine queues one command per context
  logic    valid;
  rd_cmd_t cmd;

  modport src(output valid, output cmd);
  modport dst(input valid, input cmd);
  modport mon(input valid, input cmd);

endinterface
