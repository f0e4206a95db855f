// TLP requests into the transmit queue

interface ukv_txreq_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Header is valid on the first beat, data is address-aligned
  logic                  valid;
  logic                  ready;
  logic                  sop;
  logic                  eop;
  tlp_hdr_t              hdr;
  logic     [DATA_W-1:0] data;
  logic     [  BE_W-1:0] be;

  modport src(
      output valid,
      input ready,
      output sop,
      output eop,
      output hdr,
      output data,
      output be
  );
  modport dst(input valid, output ready, input sop, input eop, input hdr, input data, input be);
  modport mon(input valid, input ready, input sop, input eop, input hdr, input data, input be);

endinterface
