// Per-context read command state

module ukv_rd_cmdstate
  import ukv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command accepted with its first request, or refused
    input logic                       accept_valid,
    input logic      [     CTX_W-1:0] accept_ctx,
    input logic                       accept_refused,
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
    input  logic                  follow_refused,
    input  logic [     CTX_W-1:0] follow_refused_ctx,

    // Done messages
    output logic                   done_pick_valid,
    output logic       [CTX_W-1:0] done_pick_ctx,
    input  logic                   done_take,
    output rd_kind_e               done_kind,
    output val_meta_t              done_meta,
    output rd_status_e             done_status
);

  rd_kind_e                                 kind            [NUM_CTX];
  val_meta_t                                meta            [NUM_CTX];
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
  logic                                     cpl_touch;

  // Events decoded per context
  logic       [NUM_CTX-1:0]                 accept_hit;
  logic       [NUM_CTX-1:0]                 issued_hit;
  logic       [NUM_CTX-1:0]                 refused_hit;
  logic       [NUM_CTX-1:0]                 cpl_hit;
  logic       [NUM_CTX-1:0]                 lost_hit;
  logic       [NUM_CTX-1:0]                 follow_take_hit;
  logic       [NUM_CTX-1:0]                 done_take_hit;

  // Next state per context
  logic       [NUM_CTX-1:0]                 touched;
  logic       [NUM_CTX-1:0]                 cancel;
  logic       [NUM_CTX-1:0][           2:0] remaining;
  logic       [NUM_CTX-1:0]                 last;
  rd_status_e [NUM_CTX-1:0]                 status_next;
  logic       [NUM_CTX-1:0]                 arm;
  logic       [NUM_CTX-1:0]                 done_set;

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

  // Decode the context of each event
  assign cpl_touch = cpl_valid && (cpl_end || cpl_line0);

  always_comb begin
    for (int index = 0; index < NUM_CTX; index++) begin
      accept_hit[index]      = accept_valid && (accept_ctx == CTX_W'(index));
      issued_hit[index]      = follow_issued && (follow_issued_ctx == CTX_W'(index));
      refused_hit[index]     = follow_refused && (follow_refused_ctx == CTX_W'(index));
      cpl_hit[index]         = cpl_touch && (cpl_ctx == CTX_W'(index));
      lost_hit[index]        = lost_valid && (lost_ctx == CTX_W'(index));
      follow_take_hit[index] = follow_take && (follow_pick_ctx == CTX_W'(index));
      done_take_hit[index]   = done_take && (done_pick_ctx == CTX_W'(index));
    end
  end

  // Work out every context's next state in parallel from its own fields, so that no context
  // number selects a field on the way to the done flags. A completion, a timeout and a refused
  // follow-up can meet on one context in the same cycle. An unissued follow-up is cancelled when
  // the first request ends without line 0 or when a follow-up is refused.
  always_comb begin
    for (int index = 0; index < NUM_CTX; index++) begin
      logic [2:0] drop;

      touched[index] = cpl_hit[index] || lost_hit[index] || refused_hit[index];
      cancel[index] = (cpl_hit[index] && cpl_end && cpl_first && !cpl_line0 && !line0_seen[index]) ||
          (lost_hit[index] && lost_first && !line0_seen[index]) || refused_hit[index];
      drop = 3'(cpl_hit[index] && cpl_end) + 3'(lost_hit[index]) +
          (cancel[index] ? 3'(follow_left[index]) : 3'd0);
      remaining[index] = 3'(outstanding[index]) - drop;
      last[index] = touched[index] && (remaining[index] == 3'd0);

      // Keep the first error of the command
      status_next[index] = status[index];
      if (status[index] == RS_OK) begin
        if (cpl_hit[index] && cpl_error) begin
          status_next[index] = cpl_malformed ? RS_MALFORMED : RS_CPL_ERROR;
        end else if (lost_hit[index]) begin
          status_next[index] = RS_TIMEOUT;
        end else if (refused_hit[index]) begin
          status_next[index] = RS_REFUSED;
        end
      end

      // Arm the follow-ups on line 0, and ask for a done message unless line 0 carries it
      arm[index] = cpl_hit[index] && cpl_line0 && !line0_seen[index] && (follow_left[index] != 2'd0);
      done_set[index] = (last[index] && !(cpl_hit[index] && cpl_line0)) ||
          (accept_hit[index] && accept_refused);
    end
  end

  assign cpl_last   = cpl_touch && last[cpl_ctx];
  assign cpl_status = status_next[cpl_ctx];
  assign cpl_kind   = kind[cpl_ctx];
  assign cpl_meta   = meta[cpl_ctx];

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
      line0_seen  <= '0;
    end else begin
      for (int index = 0; index < NUM_CTX; index++) begin
        if (accept_hit[index]) begin
          outstanding[index] <= accept_refused ? 2'd0 : accept_requests;
          status[index]      <= accept_refused ? RS_REFUSED : RS_OK;
          line0_seen[index]  <= 1'b0;
          follow_left[index] <= accept_refused ? 2'd0 : (accept_requests - 2'd1);
        end else begin
          if (touched[index]) begin
            outstanding[index] <= remaining[index][1:0];
            status[index]      <= status_next[index];
          end
          if (cpl_hit[index] && cpl_line0) begin
            line0_seen[index] <= 1'b1;
          end
          if (cancel[index]) begin
            follow_left[index] <= '0;
          end else if (issued_hit[index]) begin
            follow_left[index] <= follow_left[index] - 2'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_next <= '0;
    end else begin
      if (accept_valid) begin
        follow_next[accept_ctx] <= accept_next_line;
      end
      if (follow_issued) begin
        follow_next[follow_issued_ctx] <= follow_next[follow_issued_ctx] + LINE_IDX_W'(4);
      end
    end
  end

  // Arm follow-ups and done messages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_ready <= '0;
      done_ready   <= '0;
    end else begin
      for (int index = 0; index < NUM_CTX; index++) begin
        if (arm[index] || (issued_hit[index] && (follow_left[index] > 2'd1))) begin
          follow_ready[index] <= 1'b1;
        end else if (follow_take_hit[index]) begin
          follow_ready[index] <= 1'b0;
        end
        if (done_set[index]) begin
          done_ready[index] <= 1'b1;
        end else if (done_take_hit[index]) begin
          done_ready[index] <= 1'b0;
        end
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
