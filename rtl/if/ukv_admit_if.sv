// Admission path

interface ukv_admit_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Free context offered by the context table, and the free contexts counted with it
  logic                   free_valid;
  logic   [    CTX_W-1:0] free_ctx;
  logic   [      CTX_W:0] free_count;
  logic                   claim;

  // Request handed over once its frame is checked
  logic                   admit_valid;
  admit_t                 admit;
  logic   [KEY_REC_W-1:0] key_rec;
  cond_t                  cond;
  reply_t                 reply;

  modport rx(
      input free_valid,
      input free_ctx,
      input free_count,
      output claim,
      output admit_valid,
      output admit,
      output key_rec,
      output cond,
      output reply
  );

  modport ctx(
      output free_valid,
      output free_ctx,
      output free_count,
      input claim,
      input admit_valid,
      input admit,
      input key_rec,
      input cond,
      input reply
  );

  modport mon(
      input free_valid,
      input free_ctx,
      input free_count,
      input claim,
      input admit_valid,
      input admit,
      input key_rec,
      input cond,
      input reply
  );

endinterface
