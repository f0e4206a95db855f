// Configuration from the register block

interface ukv_cfg_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  cfg_t cfg;

  modport csr(output cfg);
  modport unit(input cfg);

endinterface
