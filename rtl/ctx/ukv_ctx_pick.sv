// Tree picker over a request bitmap

module ukv_ctx_pick #(
    parameter  int unsigned WIDTH   = 128,
    parameter  bit          ROTATE  = 1'b0,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic [  WIDTH-1:0] request,
    input  logic [INDEX_W-1:0] last,
    output logic               valid,
    output logic [INDEX_W-1:0] index
);

  // Find the lowest set bit with a log-depth tree of 2:1 selects
  function automatic logic [INDEX_W:0] lowest(input logic [WIDTH-1:0] bits);
    logic [  WIDTH-1:0] node_valid;
    logic [INDEX_W-1:0] node_index [WIDTH];
    node_valid = bits;
    for (int node = 0; node < WIDTH; node++) begin
      node_index[node] = '0;
    end
    for (int level = 0; level < INDEX_W; level++) begin
      for (int node = 0; node < (WIDTH >> (level + 1)); node++) begin
        if (node_valid[2*node]) begin
          node_index[node] = node_index[2*node];
        end else begin
          node_index[node] = node_index[2*node+1] | INDEX_W'(1 << level);
        end
        node_valid[node] = node_valid[2*node] | node_valid[2*node+1];
      end
    end
    return {node_valid[0], node_index[0]};
  endfunction

  logic [INDEX_W:0] pick_all;

  assign pick_all = lowest(request);

  if (ROTATE) begin : g_rotate
    logic [WIDTH-1:0] above;
    logic [INDEX_W:0] pick_above;

    // Prefer requests above the last grant
    always_comb begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        above[bit_index] = request[bit_index] && (INDEX_W'(bit_index) > last);
      end
    end

    assign pick_above = lowest(above);
    assign valid = pick_all[INDEX_W];
    assign index = pick_above[INDEX_W] ? pick_above[INDEX_W-1:0] : pick_all[INDEX_W-1:0];
  end else begin : g_fixed
    // The pointer only matters when rotating
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_last;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_last = ^last;
    assign valid = pick_all[INDEX_W];
    assign index = pick_all[INDEX_W-1:0];
  end

endmodule
