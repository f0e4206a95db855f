// Configuration from the register block

interface ukv_cfg_if
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  cfg_t cfg;

  modport csr(output cfg);
  modport unit(input cfg);

endinterface
