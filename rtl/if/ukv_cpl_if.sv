// Completions routed to the read engine or the lock unit

interface ukv_cpl_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // No ready: completions are never held
  logic                  valid;
  logic                  sop;
  logic                  eop;
  tlp_hdr_t              hdr;
  logic     [DATA_W-1:0] data;
  logic     [  BE_W-1:0] be;

  modport src(output valid, output sop, output eop, output hdr, output data, output be);
  modport dst(input valid, input sop, input eop, input hdr, input data, input be);
  modport mon(input valid, input sop, input eop, input hdr, input data, input be);

endinterface
