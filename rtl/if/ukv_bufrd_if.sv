// Request data buffer read port

interface ukv_bufrd_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Read data returns in request order and is always taken
  logic                  req_valid;
  logic                  req_ready;
  logic [     CTX_W-1:0] req_ctx;
  logic [LINE_IDX_W-1:0] req_line;
  logic                  rsp_valid;
  logic [    DATA_W-1:0] rsp_data;

  modport src(
      output req_valid,
      input req_ready,
      output req_ctx,
      output req_line,
      input rsp_valid,
      input rsp_data
  );
  modport dst(
      input req_valid,
      output req_ready,
      input req_ctx,
      input req_line,
      output rsp_valid,
      output rsp_data
  );
  modport mon(
      input req_valid,
      input req_ready,
      input req_ctx,
      input req_line,
      input rsp_valid,
      input rsp_data
  );

endinterface
