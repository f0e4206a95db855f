// Register access from host MMIO

interface ukv_mmio_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // One read response per read, in order, always taken
  logic                    req_valid;
  logic                    req_ready;
  logic                    req_write;
  logic [BAR_OFFSET_W-1:0] req_addr;
  logic [            31:0] req_wdata;
  logic [             3:0] req_be;
  logic                    rsp_valid;
  logic [            31:0] rsp_rdata;

  modport src(
      output req_valid,
      input req_ready,
      output req_write,
      output req_addr,
      output req_wdata,
      output req_be,
      input rsp_valid,
      input rsp_rdata
  );
  modport dst(
      input req_valid,
      output req_ready,
      input req_write,
      input req_addr,
      input req_wdata,
      input req_be,
      output rsp_valid,
      output rsp_rdata
  );
  modport mon(
      input req_valid,
      input req_ready,
      input req_write,
      input req_addr,
      input req_wdata,
      input req_be,
      input rsp_valid,
      input rsp_rdata
  );

endinterface
