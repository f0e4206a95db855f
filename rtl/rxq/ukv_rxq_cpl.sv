// Completion routing behind earlier host writes

module ukv_rxq_cpl
  import ukv_pkg::*;
#(
    localparam int unsigned ORDER_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,

    // Completion beat, already routed
    input logic                  beat_valid,
    input logic                  beat_lock,
    input logic                  beat_sop,
    input logic                  beat_eop,
    input tlp_hdr_t              beat_hdr,
    input logic     [DATA_W-1:0] beat_data,
    input logic     [  BE_W-1:0] beat_be,

    // Host writes received and applied
    input logic [ORDER_W-1:0] write_received,
    input logic [ORDER_W-1:0] write_applied,

    ukv_cpl_if.src rd_cpl,
    ukv_cpl_if.src lock_cpl
);

  // Writes drain at one per cycle, so a beat waits two cycles at most. Four entries leave a
  // margin of two.
  localparam int unsigned HOLD_DEPTH = 4;

  typedef struct packed {
    logic               lock;
    logic               sop;
    logic               eop;
    tlp_hdr_t           hdr;
    logic [DATA_W-1:0]  data;
    logic [BE_W-1:0]    be;
    logic [ORDER_W-1:0] stamp;
  } beat_t;

  // A beat may leave once the writes received before it are applied
  function automatic logic released(input logic [ORDER_W-1:0] stamp,
                                    input logic [ORDER_W-1:0] applied);
    logic [ORDER_W-1:0] wait_count;
    wait_count = stamp - applied;
    return (wait_count == '0) || wait_count[ORDER_W-1];
  endfunction

  beat_t incoming;
  beat_t hold_head;
  logic  hold_valid;
  logic  hold_full;
  logic  hold_pop;
  logic  hold_push;
  logic  pass;

  assign incoming = '{
          lock: beat_lock,
          sop: beat_sop,
          eop: beat_eop,
          hdr: beat_hdr,
          data: beat_data,
          be: beat_be,
          stamp: write_received
      };

  // Keep order: once a beat waits, every later beat queues behind it
  assign hold_pop = hold_valid && released(hold_head.stamp, write_applied);
  assign pass = beat_valid && !hold_valid && released(incoming.stamp, write_applied);
  assign hold_push = beat_valid && !pass;

  ukv_rxq_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hold_push),
      .push_data(incoming),
      .pop      (hold_pop),
      .head     (hold_head),
      .not_empty(hold_valid),
      .full     (hold_full)
  );

  // Register the outgoing beat
  beat_t out_q;
  logic  out_rd_q;
  logic  out_lock_q;
  beat_t out_next;

  assign out_next = hold_pop ? hold_head : incoming;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_rd_q   <= 1'b0;
      out_lock_q <= 1'b0;
    end else begin
      out_rd_q   <= (hold_pop || pass) && !out_next.lock;
      out_lock_q <= (hold_pop || pass) && out_next.lock;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_pop || pass) begin
      out_q <= out_next;
    end
  end

  // Hold both valids low from the first cycle of reset, before out_rd_q and out_lock_q clear
  assign rd_cpl.valid = port_rst_n && out_rd_q;
  assign rd_cpl.sop = out_q.sop;
  assign rd_cpl.eop = out_q.eop;
  assign rd_cpl.hdr = out_q.hdr;
  assign rd_cpl.data = out_q.data;
  assign rd_cpl.be = out_q.be;

  assign lock_cpl.valid = port_rst_n && out_lock_q;
  assign lock_cpl.sop = out_q.sop;
  assign lock_cpl.eop = out_q.eop;
  assign lock_cpl.hdr = out_q.hdr;
  assign lock_cpl.data = out_q.data;
  assign lock_cpl.be = out_q.be;

endmodule
