// Read and CAS requests seen leaving on the PCIe transmit stream

interface ukv_sent_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // One pulse per memory read or CAS, in the cycle its header is taken by the link core
  logic             valid;
  logic [TAG_W-1:0] tag;

  modport src(output valid, output tag);
  modport dst(input valid, input tag);
  modport mon(input valid, input tag);

endinterface
