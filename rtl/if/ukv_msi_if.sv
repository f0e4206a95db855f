// Message-signaled interrupt requests

interface ukv_msi_if (
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic        valid;
  logic        ready;
  logic [63:0] addr;
  logic [31:0] data;

  modport src(output valid, input ready, output addr, output data);
  modport dst(input valid, output ready, input addr, input data);
  modport mon(input valid, input ready, input addr, input data);

endinterface
