// Register-file wrapper with one read and one write port

module ukv_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // Pick the macro shape
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam bit USE_MACRO = BITS > 4096;
  localparam int unsigned MACRO_DEPTH = (DEPTH % 128 == 0) ? 128 : (DEPTH == 64) ? 64 : 32;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end else begin : g_macro
    // Check the shape against the kit's macros
    if ((DEPTH % MACRO_DEPTH) != 0 || (DEPTH < 32)) begin : g_bad_shape
      $error("ukv_ram_1r1w: no macro shape for DEPTH %0d", DEPTH);
    end

    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] rdata_bank  [BANKS];
    logic [BANKS-1:0] wbank_hit;
    logic [BANKS-1:0] rbank_hit;
    logic [BANKS-1:0] rbank_hit_q;

    assign wdata_pad = PAD_W'(wdata);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      if (BANKS == 1) begin : g_single
        assign wbank_hit[bank] = 1'b1;
        assign rbank_hit[bank] = 1'b1;
      end else begin : g_multi
        assign wbank_hit[bank] = (waddr[ADDR_W-1:MACRO_ADDR_W] == (ADDR_W - MACRO_ADDR_W)'(bank));
        assign rbank_hit[bank] = (raddr[ADDR_W-1:MACRO_ADDR_W] == (ADDR_W - MACRO_ADDR_W)'(bank));
      end

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] rdata_out;

        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (we && wbank_hit[bank]),
              .waddr_in (waddr[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (re && rbank_hit[bank]),
              .raddr_in (raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(rdata_out)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (we && wbank_hit[bank]),
              .waddr_in (waddr[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (re && rbank_hit[bank]),
              .raddr_in (raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(rdata_out)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (we && wbank_hit[bank]),
              .waddr_in (waddr[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (re && rbank_hit[bank]),
              .raddr_in (raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(rdata_out)
          );
        end

        assign rdata_bank[bank][column*MACRO_WIDTH+:MACRO_WIDTH] = rdata_out;
      end
    end

    // Select the bank read last cycle
    always_ff @(posedge clk) begin
      if (re) begin
        rbank_hit_q <= rbank_hit;
      end
    end

    always_comb begin
      rdata = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (rbank_hit_q[bank]) begin
          rdata = rdata_bank[bank][WIDTH-1:0];
        end
      end
    end
  end

endmodule
