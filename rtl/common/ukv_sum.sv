// Pipelined word-sum tree

module ukv_sum #(
    parameter  int unsigned WORDS  = 32,
    parameter  int unsigned SIDE_W = 1,
    localparam int unsigned STAGES = ($clog2(WORDS) + 1) / 2,
    localparam int unsigned SUM_W  = 16 + 2 * STAGES
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [ WORDS-1:0][15:0] word,
    input  logic [SIDE_W-1:0]       side_in,
    output logic [ SUM_W-1:0]       sum,
    output logic [SIDE_W-1:0]       side_out
);

  // Add groups of four, two adder levels per stage
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned INS = (WORDS + (1 << (2 * stage)) - 1) / (1 << (2 * stage));
    localparam int unsigned OUTS = (INS + 3) / 4;

    logic [4*OUTS-1:0][SUM_W-1:0] in_word;
    logic [  OUTS-1:0][SUM_W-1:0] out_word;
    logic [SIDE_W-1:0]            out_side;

    if (stage == 0) begin : g_first
      always_comb begin
        for (int i = 0; i < INS; i++) begin
          in_word[i] = SUM_W'(word[i]);
        end
        for (int i = INS; i < 4 * OUTS; i++) begin
          in_word[i] = '0;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          out_side <= '0;
        end else begin
          out_side <= side_in;
        end
      end
    end else begin : g_next
      always_comb begin
        for (int i = 0; i < INS; i++) begin
          in_word[i] = g_stage[stage-1].out_word[i];
        end
        for (int i = INS; i < 4 * OUTS; i++) begin
          in_word[i] = '0;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          out_side <= '0;
        end else begin
          out_side <= g_stage[stage-1].out_side;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < OUTS; i++) begin
        out_word[i] <= (in_word[4*i] + in_word[4*i+1]) + (in_word[4*i+2] + in_word[4*i+3]);
      end
    end
  end

  assign sum = g_stage[STAGES-1].out_word[0];
  assign side_out = g_stage[STAGES-1].out_side;

endmodule
