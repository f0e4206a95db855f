// Validator input stage

module ukv_val_input
  import ukv_pkg::*;
  import ukv_val_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    unit_rst_n,
    input  logic                    rdval_valid,
    input  rd_val_t                 rdval_msg,
    input  logic                    replay_valid,
    input  logic      [  CTX_W-1:0] replay_follower,
    input  logic      [  CTX_W-1:0] replay_leader,
    input  val_meta_t               replay_meta,
    output logic                    replay_ready,
    input  logic                    copy_valid,
    input  copy_val_t               copy_msg,
    output logic                    copy_ready,
    input  logic      [STAMP_W-1:0] stamp,
    output logic                    key_req_valid,
    output logic      [  CTX_W-1:0] key_req_ctx,
    output logic                    p3_valid,
    output logic                    p3_replay,
    output logic                    p3_copy,
    output rd_val_t                 p3_msg,
    output logic      [  CTX_W-1:0] p3_leader,
    output logic      [STAMP_W-1:0] p3_stamp,
    output copy_obj_t               p3_copy_obj
);

  // Take replays and copies on the input cycles the read engine leaves free
  // A replay enters as a bucket line of the follower whose data is still in the candidate RAM, and
  // a copy as line 0 and done of an object read, so the read engine never waits for either.
  // The inputs open with the registered copy of rst_n, in the second cycle after reset. The copy
  // is still high in the first cycle of reset, so rst_n also gates the two readies. When both
  // wait, the one not taken last goes first, so neither starves.
  logic copy_first_q;
  logic spare;
  logic replay_take;
  logic copy_take;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      copy_first_q <= 1'b0;
    end else if (replay_take) begin
      copy_first_q <= 1'b1;
    end else if (copy_take) begin
      copy_first_q <= 1'b0;
    end
  end

  assign spare = unit_rst_n && !rdval_valid;
  assign replay_take = spare && replay_valid && !(copy_valid && copy_first_q);
  assign copy_take = spare && copy_valid && !(replay_valid && !copy_first_q);
  assign replay_ready = rst_n && replay_take;
  assign copy_ready = rst_n && copy_take;

  // Read the request key for line 0, bucket lines and a copied line 0
  assign key_req_valid = (rst_n && rdval_valid && rdval_msg.line_valid &&
      (rdval_msg.kind != RD_VERSION)) || (copy_ready && copy_msg.copied);
  assign key_req_ctx = rdval_valid ? rdval_msg.ctx : copy_msg.ctx;

  // Input register
  rd_val_t                p3_rd_msg;
  logic      [ CTX_W-1:0] p3_follower;
  val_meta_t              p3_replay_meta;
  logic      [ CTX_W-1:0] p3_copy_ctx;
  logic                   p3_copied;
  logic      [DATA_W-1:0] p3_copy_data;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      p3_valid  <= 1'b0;
      p3_replay <= 1'b0;
      p3_copy   <= 1'b0;
    end else begin
      p3_valid  <= rdval_valid || replay_take || copy_take;
      p3_replay <= replay_take;
      p3_copy   <= copy_take;
    end
  end

  always_ff @(posedge clk) begin
    p3_rd_msg      <= rdval_msg;
    p3_follower    <= replay_follower;
    p3_leader      <= replay_leader;
    p3_replay_meta <= replay_meta;
    p3_stamp       <= stamp;
  end

  // Register the copy message apart from the read message
  // A data select on rdval.valid would load that input with 512 more sinks, and it also drives
  // key_rd.req_ctx within the port budgets.
  always_ff @(posedge clk) begin
    p3_copy_ctx <= copy_msg.ctx;
    p3_copied <= copy_msg.copied;
    p3_copy_data <= copy_msg.data;
    p3_copy_obj <= '{
        line_addr: copy_msg.line_addr,
        slot_lines: copy_msg.slot_lines,
        copy_lines: copy_msg.copy_lines,
        stamp: copy_msg.stamp
    };
  end

  // Turn a replay into a good bucket line of the follower after the input register
  // The select stays off rdval.valid, which also drives replay.ready. A copy becomes line 0 and
  // done of an object read, with no line when nothing was copied.
  always_comb begin
    p3_msg = p3_rd_msg;
    if (p3_replay) begin
      p3_msg.ctx        = p3_follower;
      p3_msg.kind       = RD_BUCKET;
      p3_msg.meta       = p3_replay_meta;
      p3_msg.line_valid = 1'b1;
      p3_msg.done       = 1'b1;
      p3_msg.status     = RS_OK;
    end else if (p3_copy) begin
      p3_msg.ctx        = p3_copy_ctx;
      p3_msg.kind       = RD_OBJECT;
      p3_msg.meta       = '0;
      p3_msg.line_valid = p3_copied;
      p3_msg.done       = 1'b1;
      p3_msg.status     = RS_OK;
      p3_msg.data       = p3_copy_data;
    end
  end

endmodule
