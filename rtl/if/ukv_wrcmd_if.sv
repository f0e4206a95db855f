// Write engine commands

interface ukv_wrcmd_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // No ready: one command per lock slot at most
  logic                  cmd_valid;
  wr_cmd_t               cmd;
  logic    [STAMP_W-1:0] stamp;
  logic                  done_valid;
  logic    [  CTX_W-1:0] done_ctx;
  logic                  done_skipped;

  modport lock(
      output cmd_valid,
      output cmd,
      output stamp,
      input done_valid,
      input done_ctx,
      input done_skipped
  );
  modport wr(
      input cmd_valid,
      input cmd,
      input stamp,
      output done_valid,
      output done_ctx,
      output done_skipped
  );
  modport mon(
      input cmd_valid,
      input cmd,
      input stamp,
      input done_valid,
      input done_ctx,
      input done_skipped
  );

endinterface
