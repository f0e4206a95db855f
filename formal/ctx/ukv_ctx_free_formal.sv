// Free context list formal harness

module ukv_ctx_free_formal
  import ukv_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             claim,
    input logic             drop_valid,
    input logic [CTX_W-1:0] drop_ctx,
    input logic             done_valid,
    input logic [CTX_W-1:0] done_ctx,
    input logic [CTX_W-1:0] watch_in
);

  logic               offer_valid;
  logic [  CTX_W-1:0] offer_ctx;
  logic [NUM_CTX-1:0] free_map;

  ukv_ctx_free u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .offer_valid(offer_valid),
      .offer_ctx  (offer_ctx),
      .claim      (claim),
      .drop_valid (drop_valid),
      .drop_ctx   (drop_ctx),
      .done_valid (done_valid),
      .done_ctx   (done_ctx),
      .free_map   (free_map)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Pick the watched context during reset
  logic [CTX_W-1:0] watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= watch_in;
    end
  end

  // Follow the watched context
  logic watch_offered;
  logic watch_drop;
  logic watch_done;
  logic watch_out;

  assign watch_offered = offer_valid && offer_ctx == watch;
  assign watch_drop = drop_valid && drop_ctx == watch;
  assign watch_done = done_valid && done_ctx == watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_out <= 1'b0;
    end else if (claim && watch_offered) begin
      watch_out <= 1'b1;
    end else if (watch_drop || watch_done) begin
      watch_out <= 1'b0;
    end
  end

  // Environment: a claim takes the offer, only a context that is out comes back, and only once
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (claim) begin
      assume (offer_valid);
    end
    if (watch_drop || watch_done) begin
      assume (watch_out && !(watch_drop && watch_done));
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      // A context is free, offered or out, never two of them at once
      assert (2'(free_map[watch]) + 2'(watch_offered) + 2'(watch_out) == 2'd1);
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (watch_out && watch == CTX_W'(2));
    end
  end

endmodule
