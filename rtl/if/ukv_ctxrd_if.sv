// Context table read port

interface ukv_ctxrd_if
  import ukv_pkg::*;
#(
    parameter int unsigned WIDTH = KEY_REC_W + COND_W
) (
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Data returns one cycle after the request
  logic             req_valid;
  logic [CTX_W-1:0] req_ctx;
  logic             rsp_valid;
  logic [WIDTH-1:0] rsp_data;

  modport src(output req_valid, output req_ctx, input rsp_valid, input rsp_data);
  modport dst(input req_valid, input req_ctx, output rsp_valid, output rsp_data);
  modport mon(input req_valid, input req_ctx, input rsp_valid, input rsp_data);

endinterface
