// Cache lookup hint
interface ukv_hint_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);
  // One cycle after an admission whose table and hash have a valid entry
  logic             valid;
  logic [CTX_W-1:0] hint_ctx;
  modport cache(output valid, output hint_ctx);
  modport ctx(input valid, input hint_ctx);
  modport mon(input valid, input hint_ctx);
endinterface
