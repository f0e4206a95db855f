// Answer lines offered to the cache
interface ukv_fill_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  // No ready: the cache takes every line or drops the whole fill. The lines of
  // one fill arrive in order and back to back in read order, first to last.
  logic                         valid;
  logic                         first;
  logic                         last;
  logic  [CACHE_LINE_IDX_W-1:0] line;
  logic  [          DATA_W-1:0] data;
  fill_t                        fill;
  modport tx(output valid, output first, output last, output line, output data, output fill);
  modport cache(input valid, input first, input last, input line, input data, input fill);
  modport mon(input valid, input first, input last, input line, input data, input fill);
endinterface
