// Statistics, in-flight counts and error reports

interface ukv_event_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A unit drives only its own counter bits and ties the rest low
  logic [NUM_STATS-1:0] stat_inc;
  logic                 err_valid;
  err_t                 err;
  logic                 inflight_inc;
  logic [  TABLE_W-1:0] inflight_inc_table;
  logic                 inflight_dec;
  logic [  TABLE_W-1:0] inflight_dec_table;

  modport src(
      output stat_inc,
      output err_valid,
      output err,
      output inflight_inc,
      output inflight_inc_table,
      output inflight_dec,
      output inflight_dec_table
  );
  modport csr(
      input stat_inc,
      input err_valid,
      input err,
      input inflight_inc,
      input inflight_inc_table,
      input inflight_dec,
      input inflight_dec_table
  );

endinterface
