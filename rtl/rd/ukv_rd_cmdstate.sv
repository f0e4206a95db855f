// Per-context read command state

module ukv_rd_cmdstate
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command accepted with its first request
    input logic                       accept_valid,
    input logic      [     CTX_W-1:0] accept_ctx,
    input rd_kind_e                   accept_kind,
    input val_meta_t                  accept_meta,
    input logic      [           1:0] accept_requests,
    input logic      [LINE_IDX_W-1:0] accept_next_line,

    // Completion events
    input  logic                   cpl_valid,
    input  logic       [CTX_W-1:0] cpl_ctx,
    input  logic                   cpl_line0,
    input  logic                   cpl_end,
    input  logic                   cpl_first,
    input  logic                   cpl_error,
    input  logic                   cpl_malformed,
    output logic                   cpl_last,
    output rd_status_e             cpl_status,
    output rd_kind_e               cpl_kind,
    output val_meta_t              cpl_meta,

    // Timeout events
    input logic             timeout_valid,
    input logic [CTX_W-1:0] timeout_ctx,
    input logic             timeout_first,

    // Follow-up requests
    output logic                  follow_pick_valid,
    output logic [     CTX_W-1:0] follow_pick_ctx,
    input  logic                  follow_take,
    input  logic [     CTX_W-1:0] follow_lookup_ctx,
    output logic [LINE_IDX_W-1:0] follow_next_line,
    input  logic                  follow_issued,
    input  logic [     CTX_W-1:0] follow_issued_ctx,

    // Done messages
    output logic                   done_pick_valid,
    output logic       [CTX_W-1:0] done_pick_ctx,
    input  logic                   done_take,
    output rd_kind_e               done_kind,
    output val_meta_t              done_meta,
    output rd_status_e             done_status
);

  rd_kind_e                                 kind           [NUM_CTX];
  val_meta_t                                meta           [NUM_CTX];
  logic       [NUM_CTX-1:0][           1:0] outstanding;
  rd_status_e [NUM_CTX-1:0]                 status;
  logic       [NUM_CTX-1:0]                 line0_seen;
  logic       [NUM_CTX-1:0][           1:0] follow_left;
  logic       [NUM_CTX-1:0][LINE_IDX_W-1:0] follow_next;
  logic       [NUM_CTX-1:0]                 follow_ready;
  logic       [NUM_CTX-1:0]                 done_ready;

  logic                                     lost_valid;
  logic       [  CTX_W-1:0]                 lost_ctx;
  logic                                     lost_first;
  logic                                     same_ctx;
  logic       [        2:0]                 cpl_drop;
  logic       [        2:0]                 lost_drop;
  logic       [        2:0]                 cpl_remaining;
  logic       [        2:0]                 lost_remaining;
  logic                                     cpl_cancel;
  logic                                     lost_cancel;
  logic                                     lost_last;
  rd_status_e                               lost_status;
  logic                                     cpl_arm;
  logic                                     cpl_touch;

  // Take timeouts a cycle late to keep the sweep's tag lookup off the context update. The slot
  // is already in quarantine and no completion of it is in flight, so nothing can end the
  // request or see line 0 for it meanwhile.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_valid <= 1'b0;
    end else begin
      lost_valid <= timeout_valid;
    end
  end

  always_ff @(posedge clk) begin
    lost_ctx   <= timeout_ctx;
    lost_first <= timeout_first;
  end

  // Count ended requests, and unissued follow-ups when the first request ends without line 0
  assign cpl_touch = cpl_valid && (cpl_end || cpl_line0);
  assign same_ctx = cpl_touch && lost_valid && (cpl_ctx == lost_ctx);
  assign cpl_cancel = cpl_end && cpl_first && !line0_seen[cpl_ctx] && !cpl_line0;
  assign lost_cancel = lost_first && !line0_seen[lost_ctx];
  assign cpl_drop = cpl_end ? (3'd1 + (cpl_cancel ? 3'(follow_left[cpl_ctx]) : 3'd0)) : 3'd0;
  assign lost_drop = 3'd1 + (lost_cancel ? 3'(follow_left[lost_ctx]) : 3'd0);
  assign cpl_remaining = 3'(outstanding[cpl_ctx]) - cpl_drop - (same_ctx ? lost_drop : 3'd0);
  assign lost_remaining = 3'(outstanding[lost_ctx]) - lost_drop;
  assign cpl_last = cpl_touch && (cpl_remaining == 3'd0);
  assign lost_last = lost_valid && !same_ctx && (lost_remaining == 3'd0);
  assign cpl_arm = cpl_valid && cpl_line0 && !line0_seen[cpl_ctx] && (follow_left[cpl_ctx] != 2'd0);

  // Keep the first error of the command
  always_comb begin
    cpl_status = status[cpl_ctx];
    if (cpl_status == RS_OK) begin
      if (cpl_touch && cpl_error) begin
        cpl_status = cpl_malformed ? RS_MALFORMED : RS_CPL_ERROR;
      end else if (same_ctx) begin
        cpl_status = RS_TIMEOUT;
      end
    end
    lost_status = (status[lost_ctx] == RS_OK) ? RS_TIMEOUT : status[lost_ctx];
  end

  assign cpl_kind = kind[cpl_ctx];
  assign cpl_meta = meta[cpl_ctx];

  // Update command fields
  always_ff @(posedge clk) begin
    if (accept_valid) begin
      kind[accept_ctx] <= accept_kind;
      meta[accept_ctx] <= accept_meta;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      status      <= {NUM_CTX{RS_OK}};
      follow_left <= '0;
      follow_next <= '0;
      line0_seen  <= '0;
    end else begin
      if (accept_valid) begin
        outstanding[accept_ctx] <= accept_requests;
        status[accept_ctx]      <= RS_OK;
        line0_seen[accept_ctx]  <= 1'b0;
        follow_left[accept_ctx] <= accept_requests - 2'd1;
        follow_next[accept_ctx] <= accept_next_line;
      end
      if (follow_issued) begin
        follow_left[follow_issued_ctx] <= follow_left[follow_issued_ctx] - 2'd1;
        follow_next[follow_issued_ctx] <= follow_next[follow_issued_ctx] + LINE_IDX_W'(4);
      end
      if (lost_valid && !same_ctx) begin
        outstanding[lost_ctx] <= lost_remaining[1:0];
        status[lost_ctx]      <= lost_status;
        if (lost_cancel) begin
          follow_left[lost_ctx] <= '0;
        end
      end
      if (cpl_touch) begin
        outstanding[cpl_ctx] <= cpl_remaining[1:0];
        status[cpl_ctx]      <= cpl_status;
        if (cpl_line0) begin
          line0_seen[cpl_ctx] <= 1'b1;
        end
        if (cpl_cancel || (same_ctx && lost_cancel)) begin
          follow_left[cpl_ctx] <= '0;
        end
      end
    end
  end

  // Arm follow-ups and done messages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_ready <= '0;
      done_ready   <= '0;
    end else begin
      if (follow_take) begin
        follow_ready[follow_pick_ctx] <= 1'b0;
      end
      if (cpl_arm) begin
        follow_ready[cpl_ctx] <= 1'b1;
      end
      if (follow_issued && (follow_left[follow_issued_ctx] > 2'd1)) begin
        follow_ready[follow_issued_ctx] <= 1'b1;
      end
      if (done_take) begin
        done_ready[done_pick_ctx] <= 1'b0;
      end
      if (cpl_last && !cpl_line0) begin
        done_ready[cpl_ctx] <= 1'b1;
      end
      if (lost_last) begin
        done_ready[lost_ctx] <= 1'b1;
      end
    end
  end

  ukv_rd_pick #(
      .WIDTH(NUM_CTX)
  ) u_follow_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (follow_ready),
      .take      (follow_take),
      .pick_valid(follow_pick_valid),
      .pick_index(follow_pick_ctx)
  );

  ukv_rd_pick #(
      .WIDTH(NUM_CTX)
  ) u_done_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (done_ready),
      .take      (done_take),
      .pick_valid(done_pick_valid),
      .pick_index(done_pick_ctx)
  );

  assign follow_next_line = follow_next[follow_lookup_ctx];
  assign done_kind        = kind[done_pick_ctx];
  assign done_meta        = meta[done_pick_ctx];
  assign done_status      = status[done_pick_ctx];

endmodule
