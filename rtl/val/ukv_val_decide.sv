// Validator decision

module ukv_val_decide
  import ukv_pkg::*;
  import ukv_val_pkg::*;
#(
    parameter bit PUT_EN = 1'b1
) (
    // The read status is used up at P6 and the line 0 stamp by the record match
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_ctl_t                   p7_msg,
    input  line_res_t                  p7_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       p7_copy,
    input  logic                       p7_copied,
    input  logic                       p7_young,
    input  logic                       p7_read_ok,
    input  cand_t                      p7_cur,
    input  cand_t                      p7_next,
    input  logic                       p7_next_any,
    input  logic                       p7_rec_ok,
    input  logic      [ VERSION_W-1:0] p7_rec_version,
    input  logic                       p7_hold_found,
    input  logic      [SLOT_IDX_W-1:0] p7_hold_slot,
    input  logic      [ ATTEMPT_W-1:0] p7_attempt_stored,
    input  logic      [ ATTEMPT_W-1:0] retry_budget,
    output action_e                    p7_action,
    output verdict_t                   p7_verdict,
    output logic                       p7_key_mismatch
);

  // Version from which a lock may be taken
  function automatic logic [VERSION_W-1:0] even_version(input logic [VERSION_W-1:0] version);
    return version[0] ? version + 1'b1 : version;
  endfunction

  logic                 p7_put_locked;
  logic                 p7_is_put;
  logic                 p7_too_large;
  logic                 p7_charge;
  logic                 p7_mismatch;
  logic [ATTEMPT_W-1:0] p7_attempt_base;
  logic [ATTEMPT_W-1:0] p7_attempt;
  logic [ATTEMPT_W-1:0] p7_budget;
  logic [  ATTEMPT_W:0] p7_attempt_next;
  logic                 p7_fallback;
  logic                 p7_version_hit;
  logic                 p7_cached;
  logic                 p7_copy_ok;
  logic                 p7_cached_ok;
  logic                 p7_held_ok;

  // Count the failed CAS of a charged bucket read before deciding it
  // A bucket read never fails an attempt, so the one increment serves both cases.
  assign p7_attempt_base = (p7_msg.kind == RD_BUCKET && p7_msg.meta.fresh && !p7_put_locked) ? '0 :
      p7_attempt_stored;
  assign p7_attempt_next = (p7_attempt_base == '1) ? {1'b0, p7_attempt_base} :
      p7_attempt_base + 1'b1;
  assign p7_attempt = p7_charge ? p7_attempt_next[ATTEMPT_W-1:0] : p7_attempt_base;
  assign p7_budget = (retry_budget == '0) ? ATTEMPT_W'(1) : retry_budget;
  assign p7_fallback = p7_attempt_next >= {1'b0, p7_budget};

  // Decide the writer cases of a first-line or bucket read
  // Only a PUT or DELETE reads its first line or bucket under the lock, because a locked GET reads
  // the whole object.
  if (PUT_EN) begin : g_put_line0
    assign p7_put_locked = p7_msg.meta.locked;
    assign p7_is_put = p7_msg.meta.is_put;
    assign p7_too_large = p7_msg.meta.is_put && !p7_res.fits;
    assign p7_mismatch = p7_msg.meta.is_put && p7_res.mismatch;
    assign p7_charge = p7_msg.meta.charge && (p7_msg.kind == RD_BUCKET) && !p7_msg.meta.locked;
  end else begin : g_no_put_line0
    assign p7_put_locked = 1'b0;
    assign p7_is_put = 1'b0;
    assign p7_too_large = 1'b0;
    assign p7_mismatch = 1'b0;
    assign p7_charge = 1'b0;
  end

  // Judge a copy as a whole object read, and a cached re-read against the copy
  assign p7_version_hit = (p7_res.v2 == p7_res.v1 && !p7_res.v1[0]) || p7_rec_ok;
  assign p7_cached = (p7_msg.kind == RD_VERSION) && p7_msg.meta.cached;
  assign p7_copy_ok = p7_copied && p7_res.key_match && p7_res.sane && !p7_res.v1[0];
  assign p7_cached_ok = p7_read_ok && p7_version_hit && p7_res.cached && p7_young;
  assign p7_held_ok = p7_copy ? p7_copy_ok : p7_cached_ok;

  // Choose the verdict
  always_comb begin
    p7_action          = ACT_NONE;
    p7_key_mismatch    = 1'b0;
    p7_verdict         = '0;
    p7_verdict.ctx     = p7_msg.ctx;
    p7_verdict.attempt = p7_attempt;
    p7_verdict.verdict = VD_ERROR;

    // Take the candidate and line results only from a read that succeeded
    if (p7_read_ok) begin
      p7_verdict.line_addr = p7_cur.line_addr;
      p7_verdict.lines     = p7_cur.lines;
      // A bucket read has written no line result of its candidate yet
      p7_verdict.value_len = (p7_msg.kind == RD_BUCKET) ? '0 : p7_res.value_len;
      case (p7_msg.kind)
        RD_BUCKET: begin
          if (p7_put_locked) begin
            p7_verdict.verdict = p7_hold_found ? VD_CHECK_OK : VD_CHECK_FAIL;
            p7_verdict.slot    = p7_hold_slot;
          end else begin
            p7_action = ACT_NEXT;
          end
        end

        RD_OBJECT: begin
          if (p7_msg.meta.locked) begin
            p7_verdict.verdict = (p7_res.key_match && p7_res.sane) ? VD_CHECK_OK : VD_CHECK_FAIL;
            p7_verdict.version = p7_res.v1;
          end else if (!p7_res.key_match) begin
            p7_action = ACT_NEXT;
            p7_key_mismatch = 1'b1;
          end else if (!p7_res.sane || (p7_res.v1[0] && !p7_rec_ok)) begin
            p7_action = ACT_FAIL;
          end else begin
            p7_verdict.verdict = VD_OBJECT_OK;
            p7_verdict.version = p7_res.v1;
          end
        end

        RD_VERSION: begin
          if (p7_version_hit) begin
            p7_verdict.verdict = VD_HIT;
            p7_verdict.version = p7_rec_ok ? p7_rec_version : p7_res.v1;
            p7_verdict.clean   = !p7_rec_ok && !p7_msg.meta.locked && !p7_msg.meta.cached;
          end else begin
            p7_action = ACT_FAIL;
          end
        end

        default: begin
          if (p7_put_locked) begin
            p7_verdict.verdict = (p7_res.key_match && p7_res.live) ? VD_CHECK_OK : VD_CHECK_FAIL;
            p7_verdict.version = p7_res.v1;
          end else if (!p7_res.key_match) begin
            p7_action = ACT_NEXT;
            p7_key_mismatch = 1'b1;
          end else if (!p7_res.live) begin
            // Host software may have moved the key, so a PUT tries again and a GET on the locked
            // path restarts at the bucket read as after a failed check
            if (p7_is_put) begin
              p7_action = ACT_FAIL;
            end else begin
              p7_verdict.verdict = VD_CHECK_FAIL;
            end
          end else if (p7_too_large) begin
            p7_verdict.verdict = VD_TOO_LARGE;
          end else if (p7_mismatch) begin
            p7_verdict.verdict = VD_MISMATCH;
            p7_verdict.version = p7_res.v1;
          end else begin
            p7_verdict.verdict = VD_OBJECT_OK;
            p7_verdict.version = even_version(p7_res.v1);
          end
        end
      endcase
    end

    // Move to the next candidate or give up
    if (p7_action == ACT_NEXT) begin
      if (p7_next_any) begin
        p7_verdict.verdict   = VD_CANDIDATE;
        p7_verdict.line_addr = p7_next.line_addr;
        p7_verdict.lines     = p7_next.lines;
      end else begin
        p7_verdict.verdict = VD_NOT_FOUND;
      end
    end

    // Count a failed attempt
    // A PUT out of attempts answers BUSY, since it was already headed for the lock.
    if (p7_action == ACT_FAIL) begin
      p7_verdict.attempt = p7_attempt_next[ATTEMPT_W-1:0];
      if (p7_fallback && p7_is_put) begin
        p7_verdict.verdict = VD_BUSY;
      end else if (p7_fallback) begin
        p7_verdict.verdict = VD_FALLBACK;
        if (p7_msg.kind == RD_VERSION) begin
          p7_verdict.version = even_version(p7_res.v2);
        end else begin
          p7_verdict.version = even_version(p7_res.v1);
        end
      end else begin
        p7_verdict.verdict = VD_RETRY;
      end
    end

    // End a copy or a cached re-read that fails as stale
    // Stale is never a failed attempt or a key mismatch, so no count moves. A re-read that failed
    // is told apart, because it costs an error restart.
    if (p7_copy || p7_cached) begin
      p7_action       = ACT_NONE;
      p7_key_mismatch = 1'b0;
      if (!p7_held_ok) begin
        p7_verdict         = '0;
        p7_verdict.ctx     = p7_msg.ctx;
        p7_verdict.attempt = p7_attempt_stored;
        p7_verdict.verdict = (p7_cached && !p7_read_ok) ? VD_STALE_ERR : VD_STALE;
      end
    end
  end

endmodule
