// Bucket line replay to the validator

interface ukv_replay_if
  import ukv_pkg::*;
(
    // Clock and reset are kept for checkers bound to the path
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The leader's stored bucket line is decided again for the follower with the follower's own
  // signature, and its verdict returns on the verdict path under the follower's context
  logic                  valid;
  logic                  ready;
  logic      [CTX_W-1:0] follower;
  logic      [CTX_W-1:0] leader;
  val_meta_t             meta;

  modport ctx(output valid, output follower, output leader, output meta, input ready);
  modport val(input valid, input follower, input leader, input meta, output ready);
  modport mon(input valid, input follower, input leader, input meta, input ready);

endinterface
