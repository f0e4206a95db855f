// Request data buffer write port

interface ukv_bufwr_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic                  valid;
  logic                  ready;
  logic [     CTX_W-1:0] ctx;
  logic [LINE_IDX_W-1:0] line;
  logic [    DATA_W-1:0] data;

  modport src(output valid, input ready, output ctx, output line, output data);
  modport dst(input valid, output ready, input ctx, input line, input data);
  modport mon(input valid, input ready, input ctx, input line, input data);

endinterface
