// Posted payload buffer

module ukv_txq_pbuf
  import ukv_pkg::*;
#(
    parameter  int unsigned NUM_P  = TXQ_POSTED,
    localparam int unsigned SLOT_W = $clog2(NUM_P),
    localparam int unsigned LINES  = NUM_P * (TXQ_SLOT_BYTES / LINE_BYTES),
    localparam int unsigned BEAT_W = 3
) (
    input logic clk,

    // Beats from the posted writer
    input logic              we,
    input logic [SLOT_W-1:0] wslot,
    input logic [BEAT_W-1:0] wbeat,
    input logic [DATA_W-1:0] wdata,
    input logic [  BE_W-1:0] wbe,

    // Beats to the sequencer, one cycle after re
    input  logic              re,
    input  logic [SLOT_W-1:0] rslot,
    input  logic [       1:0] rbeat,
    output logic [DATA_W-1:0] rdata,
    output logic [  BE_W-1:0] rbe
);

  logic [     DATA_W-1:0] first_data_q;
  logic [       BE_W-1:0] first_be_q;
  logic [     DATA_W-1:0] line_data;
  logic [       BE_W-1:0] line_be;
  logic [DATA_W+BE_W-1:0] ram_rdata;

  // Keep the first beat, a fifth beat shares its line
  always_ff @(posedge clk) begin
    if (we && wbeat == '0) begin
      first_data_q <= wdata;
      first_be_q   <= wbe;
    end
  end

  // Merge a fifth beat into line 0 of the slot
  always_comb begin
    line_data = wdata;
    line_be   = wbe;
    if (wbeat == BEAT_W'(4)) begin
      line_be = wbe | first_be_q;
      for (int lane = 0; lane < BE_W; lane++) begin
        if (!wbe[lane]) begin
          line_data[lane*8+:8] = first_data_q[lane*8+:8];
        end
      end
    end
  end

  ukv_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(DATA_W + BE_W)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr({wslot, wbeat[1:0]}),
      .wdata({line_be, line_data}),
      .re   (re),
      .raddr({rslot, rbeat}),
      .rdata(ram_rdata)
  );

  assign {rbe, rdata} = ram_rdata;

endmodule
