// Pipelined first-set picker

module ukv_rd_pick #(
    parameter  int unsigned WIDTH   = 256,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  WIDTH-1:0] request,
    input  logic               take,
    output logic               pick_valid,
    output logic [INDEX_W-1:0] pick_index
);

  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUP_IDX_W = 4;
  localparam int unsigned GROUPS = WIDTH / GROUP_W;
  localparam int unsigned GROUP_SEL_W = INDEX_W - GROUP_IDX_W;

  logic [      WIDTH-1:0] request_masked;
  logic [     GROUPS-1:0] group_any;
  logic [GROUP_IDX_W-1:0] group_first      [GROUPS];
  logic [     GROUPS-1:0] group_any_q;
  logic [GROUP_IDX_W-1:0] group_first_q    [GROUPS];
  logic [     GROUPS-1:0] group_any_masked;
  logic                   pick_found;
  logic [GROUP_SEL_W-1:0] pick_group;

  // Hide the entry taken this cycle, whose request bit clears only at the edge
  always_comb begin
    request_masked = request;
    if (take) begin
      request_masked[pick_index] = 1'b0;
    end
  end

  // Encode each group of 16
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group]   = |request_masked[group*GROUP_W+:GROUP_W];
      group_first[group] = '0;
      for (int bit_index = GROUP_W - 1; bit_index >= 0; bit_index--) begin
        if (request_masked[group*GROUP_W+bit_index]) begin
          group_first[group] = GROUP_IDX_W'(bit_index);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_any_q <= '0;
    end else begin
      group_any_q <= group_any;
    end
  end

  always_ff @(posedge clk) begin
    group_first_q <= group_first;
  end

  // Drop the group whose registered pick is the entry taken this cycle
  always_comb begin
    group_any_masked = group_any_q;
    if (take && (group_first_q[pick_index[INDEX_W-1:GROUP_IDX_W]] == pick_index[GROUP_IDX_W-1:0]))
    begin
      group_any_masked[pick_index[INDEX_W-1:GROUP_IDX_W]] = 1'b0;
    end
  end

  // Pick the lowest group
  always_comb begin
    pick_found = 1'b0;
    pick_group = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any_masked[group]) begin
        pick_found = 1'b1;
        pick_group = GROUP_SEL_W'(group);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_index <= '0;
    end else begin
      pick_valid <= pick_found;
      pick_index <= {pick_group, group_first_q[pick_group]};
    end
  end

endmodule
