// Free context list

module ukv_ctx_free
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Offer to the receive unit
    output logic             offer_valid,
    output logic [CTX_W-1:0] offer_ctx,
    input  logic             claim,

    // Contexts given back
    input logic             drop_valid,
    input logic [CTX_W-1:0] drop_ctx,
    input logic             done_valid,
    input logic [CTX_W-1:0] done_ctx,

    output logic [NUM_CTX-1:0] free_map,
    output logic [    CTX_W:0] free_count
);

  logic               pick_valid;
  logic [  CTX_W-1:0] pick_ctx;
  logic               load;
  logic [NUM_CTX-1:0] take_mask;
  logic [NUM_CTX-1:0] give_mask;

  // Pick the lowest free context, the offered one is already out of the map
  ukv_ctx_pick #(
      .WIDTH (NUM_CTX),
      .ROTATE(1'b0)
  ) u_pick (
      .request(free_map),
      .last   ('0),
      .valid  (pick_valid),
      .index  (pick_ctx)
  );

  assign load = !offer_valid || claim;

  always_comb begin
    take_mask = '0;
    give_mask = '0;
    if (load && pick_valid) begin
      take_mask[pick_ctx] = 1'b1;
    end
    if (drop_valid) begin
      give_mask[drop_ctx] = 1'b1;
    end
    if (done_valid) begin
      give_mask[done_ctx] = 1'b1;
    end
  end

  // Refill the offer register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_map    <= '1;
      offer_valid <= 1'b0;
      offer_ctx   <= '0;
    end else begin
      free_map <= (free_map & ~take_mask) | give_mask;
      if (load) begin
        offer_valid <= pick_valid;
        offer_ctx   <= pick_ctx;
      end
    end
  end

  // Count the free contexts with the offered one, as of the last cycle's claims and returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= (CTX_W + 1)'(NUM_CTX);
    end else begin
      free_count <= free_count - (CTX_W + 1)'(claim && offer_valid) + (CTX_W + 1)'(drop_valid) +
          (CTX_W + 1)'(done_valid);
    end
  end

endmodule
