// Read commands into the read engine

interface ukv_rdcmd_if
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // No ready: the read engine queues one command per context
  logic    valid;
  rd_cmd_t cmd;

  modport src(output valid, output cmd);
  modport dst(input valid, input cmd);
  modport mon(input valid, input cmd);

endinterface
