// One-port RAM wrapper

module ukv_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Pick the macro shape
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam bit USE_MACRO = BITS > 4096;
  localparam int unsigned MACRO_DEPTH = (DEPTH % 256 == 0) ? 256 : (DEPTH == 128) ? 128 : 64;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 256) ? ((WIDTH > 128) ? 256 : 32) :
      (MACRO_DEPTH == 128) ? 64 : 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end
        rdata <= mem[addr];
      end
    end
  end else begin : g_macro
    // Check the shape against the kit's macros
    if ((DEPTH % MACRO_DEPTH) != 0 || (DEPTH < 64)) begin : g_bad_shape
      $error("ukv_ram_1p: no macro shape for DEPTH %0d", DEPTH);
    end

    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] rdata_bank [BANKS];
    logic [BANKS-1:0] bank_hit;
    logic [BANKS-1:0] bank_hit_q;

    assign wdata_pad = PAD_W'(wdata);

    // Decode the bank
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      if (BANKS == 1) begin : g_single
        assign bank_hit[bank] = 1'b1;
      end else begin : g_multi
        assign bank_hit[bank] = (addr[ADDR_W-1:MACRO_ADDR_W] == (ADDR_W - MACRO_ADDR_W)'(bank));
      end

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] rd_out;

        if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (en && bank_hit[bank]),
              .we_in  (we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rd_out)
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (en && bank_hit[bank]),
              .we_in  (we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rd_out)
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (en && bank_hit[bank]),
              .we_in  (we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rd_out)
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (en && bank_hit[bank]),
              .we_in  (we),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rd_out)
          );
        end

        assign rdata_bank[bank][column*MACRO_WIDTH+:MACRO_WIDTH] = rd_out;
      end
    end

    // Select the bank read last cycle
    always_ff @(posedge clk) begin
      if (en) begin
        bank_hit_q <= bank_hit;
      end
    end

    always_comb begin
      rdata = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_hit_q[bank]) begin
          rdata = rdata_bank[bank][WIDTH-1:0];
        end
      end
    end
  end

endmodule
