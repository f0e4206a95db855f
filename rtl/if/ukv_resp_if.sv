// Response requests and context release

interface ukv_resp_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // No ready: the response unit queues one request per context
  logic              valid;
  resp_t             resp;
  logic              done_valid;
  logic  [CTX_W-1:0] done_ctx;

  modport ctx(output valid, output resp, input done_valid, input done_ctx);
  modport tx(input valid, input resp, output done_valid, output done_ctx);
  modport mon(input valid, input resp, input done_valid, input done_ctx);

endinterface
