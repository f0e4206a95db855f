// Seqlock validator

module ukv_val
  import ukv_pkg::*;
  import ukv_val_pkg::*;
#(
    parameter bit PUT_EN = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
          ukv_cfg_if.unit     cfg,
          ukv_rdval_if.dst    rdval,
          ukv_replay_if.val   replay,
          ukv_cacheval_if.val cacheval,
          ukv_ctxrd_if.src    key_rd,
          ukv_lockrec_if.val  lockrec,
          ukv_verdict_if.src  verdict,
          ukv_event_if.src    evt
);

  localparam int unsigned OBJ_VLEN_W = 16;
  localparam int unsigned SIZE_W = OBJ_VLEN_W + 1;
  localparam int unsigned KEY_CHUNKS = KEY_W / 32;
  localparam int unsigned LINE_COUNT_W = VALUE_LEN_W + 1;

  localparam int unsigned LINE_RES_W = $bits(line_res_t);

  // Reset the unit from a registered copy of rst_n, so that the port drives only the gates that
  // hold the outputs low
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // A version split for the record compare, with its upper part decremented ahead of time
  typedef struct packed {
    logic [VERSION_W-3:0] upper;
    logic [VERSION_W-3:0] upper_less;
    logic [1:0]           low;
  } window_t;

  function automatic window_t version_window(input logic [VERSION_W-1:0] version);
    window_t window;
    window.upper = version[VERSION_W-1:2];
    window.upper_less = version[VERSION_W-1:2] - 1'b1;
    window.low = version[1:0];
    return window;
  endfunction

  // Test version - base < 3 with wrapping, as equality on the upper bits
  // The borrow of the two low bits picks which upper part the base must equal, so no carry
  // chain starts at the base, which comes from the record ports.
  function automatic logic in_window(input window_t window, input logic [VERSION_W-1:0] base);
    logic [2:0] low_diff;
    low_diff = {1'b0, window.low} - {1'b0, base[1:0]};
    return (low_diff[1:0] != 2'd3) && (low_diff[2] ? (base[VERSION_W-1:2] == window.upper_less) :
        (base[VERSION_W-1:2] == window.upper));
  endfunction

  // Slots that link an object under the signature
  function automatic logic [SLOTS_PER_BUCKET-1:0] slot_mask(
      input slot_t [SLOTS_PER_BUCKET-1:0] slots, input logic [SIG_W-1:0] sig);
    logic [SLOTS_PER_BUCKET-1:0] mask;
    for (int slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
      mask[slot] = (slots[slot].sig == sig) && (slots[slot].lines != '0) &&
          (slots[slot].lines <= OBJ_LINES_W'(OBJ_MAX_LINES));
    end
    return mask;
  endfunction

  // Per-context decision state
  logic    [SLOTS_PER_BUCKET-1:0] remaining_q  [NUM_CTX];
  logic    [      SLOT_IDX_W-1:0] cur_idx_q    [NUM_CTX];
  logic    [     OBJ_LINES_W-1:0] cur_lines_q  [NUM_CTX];
  logic    [       ATTEMPT_W-1:0] attempt_q    [NUM_CTX];
  logic    [         NUM_CTX-1:0] seen_q;

  // Keep the bucket line as the candidate list
  // Lines of a failed read are kept out of the candidate RAM and the line results, so that
  // nothing of a failed read is ever decided on. A DELETE's bucket read under the lock is kept out
  // as well, because a restart after it must go on from the candidates found before the lock.
  // Every message writes in its own P5 cycle and reads in its own P4 cycle, so a replay, which
  // reads the leader's entry and writes the follower's, never meets a line on either port.
  logic    [          DATA_W-1:0] cand_rdata;
  logic                           cand_we;
  logic    [           CTX_W-1:0] cand_raddr;
  logic    [          DATA_W-1:0] cand_wdata;
  logic                           p4_valid;
  rd_val_t                        p4_msg;
  logic                           p4_replay;
  logic    [           CTX_W-1:0] p4_leader;
  logic                           p5_valid;
  rd_val_t                        p5_msg;
  logic                           p5_replay;
  logic                           p5_bucket_ok;

  assign cand_we = p5_valid && p5_bucket_ok;
  assign cand_raddr = p4_replay ? p4_leader : p4_msg.ctx;
  assign cand_wdata = p5_replay ? cand_rdata : p5_msg.data;

  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(DATA_W)
  ) u_cand_ram (
      .clk  (clk),
      .we   (cand_we),
      .waddr(p5_msg.ctx),
      .wdata(cand_wdata),
      .re   (p4_valid && p4_msg.done),
      .raddr(cand_raddr),
      .rdata(cand_rdata)
  );

  // Input stage, key compare on the key record as it leaves the RAM
  logic                      p3_valid;
  rd_val_t                   p3_msg;
  logic                      p3_replay;
  logic                      p3_copy;
  copy_obj_t                 p3_copy_obj;
  logic      [    CTX_W-1:0] p3_leader;
  logic      [  STAMP_W-1:0] p3_stamp;
  logic      [KEY_REC_W-1:0] p3_key;

  ukv_val_input u_input (
      .clk            (clk),
      .rst_n          (rst_n),
      .unit_rst_n     (unit_rst_n),
      .rdval_valid    (rdval.valid),
      .rdval_msg      (rdval.msg),
      .replay_valid   (replay.valid),
      .replay_follower(replay.follower),
      .replay_leader  (replay.leader),
      .replay_meta    (replay.meta),
      .replay_ready   (replay.ready),
      .copy_valid     (cacheval.valid),
      .copy_msg       (cacheval.msg),
      .copy_ready     (cacheval.ready),
      .stamp          (lockrec.stamp),
      .key_req_valid  (key_rd.req_valid),
      .key_req_ctx    (key_rd.req_ctx),
      .p3_valid       (p3_valid),
      .p3_replay      (p3_replay),
      .p3_copy        (p3_copy),
      .p3_msg         (p3_msg),
      .p3_leader      (p3_leader),
      .p3_stamp       (p3_stamp),
      .p3_copy_obj    (p3_copy_obj)
  );

  assign p3_key = key_rd.rsp_data[KEY_REC_W-1:0];

  // Take the condition from above the key record
  // A port without room for it, which a unit synthesized alone with the interface default has,
  // reads as unconditional, so the elaboration warns.
  localparam int unsigned KEY_RD_W = key_rd.WIDTH;

  cond_t p3_cond;

  if (PUT_EN && KEY_RD_W >= KEY_REC_W + COND_W) begin : g_cond_rec
    assign p3_cond = key_rd.rsp_data[KEY_REC_W+:COND_W];
  end else begin : g_no_cond_rec
    if (PUT_EN) begin : g_narrow
      $warning("ukv_val: key_rd is %0d bits wide, without the condition", KEY_RD_W);
    end
    assign p3_cond = '0;
  end

  // Split the object header
  logic [            7:0] p3_obj_key_len;
  logic [            7:0] p3_obj_flags;
  logic [ OBJ_VLEN_W-1:0] p3_obj_vlen;
  logic [OBJ_LINES_W-1:0] p3_cur_lines;
  logic [OBJ_LINES_W-1:0] p3_slot_lines;
  logic [ KEY_CHUNKS-1:0] p3_chunk_eq;
  logic                   p3_len_eq;
  logic                   p3_vlen_ok;
  logic                   p3_size_ok;
  logic [      SIG_W-1:0] p3_sig;

  assign p3_obj_key_len = p3_msg.data[8*OBJ_KEY_LEN_OFFSET+:8];
  assign p3_obj_flags = p3_msg.data[8*OBJ_FLAGS_OFFSET+:8];
  assign p3_obj_vlen = p3_msg.data[8*OBJ_VALUE_LEN_OFFSET+:OBJ_VLEN_W];
  assign p3_cur_lines = cur_lines_q[p3_msg.ctx];
  assign p3_slot_lines = p3_copy ? p3_copy_obj.slot_lines : p3_cur_lines;

  always_comb begin
    for (int chunk = 0; chunk < KEY_CHUNKS; chunk++) begin
      p3_chunk_eq[chunk] = p3_msg.data[8*OBJ_KEY_OFFSET+32*chunk+:32] == p3_key[32*chunk+:32];
    end
  end

  assign p3_len_eq = p3_obj_key_len == p3_key[KEY_W+:8];
  assign p3_vlen_ok = p3_obj_vlen <= OBJ_VLEN_W'(VALUE_MAX_BYTES);
  assign p3_size_ok = (SIZE_W'(p3_obj_vlen) + SIZE_W'(OBJ_VALUE_OFFSET)) <=
      SIZE_W'({p3_slot_lines, LINE_SHIFT'(0)});
  assign p3_sig = p3_msg.meta.sig;

  // Slot match stage
  logic      [         STAMP_W-1:0] p4_stamp;
  logic      [           SIG_W-1:0] p4_sig;
  logic      [      KEY_CHUNKS-1:0] p4_chunk_eq;
  logic                             p4_len_eq;
  logic                             p4_live;
  logic                             p4_vlen_ok;
  logic                             p4_size_ok;
  logic      [     VALUE_LEN_W-1:0] p4_vlen;
  logic      [SLOTS_PER_BUCKET-1:0] p4_mask;
  slot_t     [SLOTS_PER_BUCKET-1:0] p4_slots;
  logic                             p4_copy;
  copy_obj_t                        p4_copy_obj;
  logic      [    LINE_COUNT_W-1:0] p4_value_lines;
  logic                             p4_copy_header_ok;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      p4_valid  <= 1'b0;
      p4_replay <= 1'b0;
      p4_copy   <= 1'b0;
    end else begin
      p4_valid  <= p3_valid;
      p4_replay <= p3_replay;
      p4_copy   <= p3_copy;
    end
  end

  always_ff @(posedge clk) begin
    p4_msg      <= p3_msg;
    p4_leader   <= p3_leader;
    p4_stamp    <= p3_stamp;
    p4_sig      <= p3_sig;
    p4_chunk_eq <= p3_chunk_eq;
    p4_len_eq   <= p3_len_eq;
    p4_live     <= p3_obj_flags[OBJ_FLAG_LIVE];
    p4_vlen_ok  <= p3_vlen_ok;
    p4_size_ok  <= p3_size_ok;
    p4_vlen     <= p3_obj_vlen[VALUE_LEN_W-1:0];
    p4_copy_obj <= p3_copy_obj;
  end

  assign p4_slots = p4_msg.data;

  // Check the copied lines against the header, from line 0 to the value's last line
  // A length over 472 fails the length check, so nine bits of it are enough here.
  assign p4_value_lines = (LINE_COUNT_W'(p4_vlen) +
      LINE_COUNT_W'(OBJ_VALUE_OFFSET + LINE_BYTES - 1)) >> LINE_SHIFT;
  assign p4_copy_header_ok = (p4_vlen != '0) &&
      (p4_value_lines == LINE_COUNT_W'(p4_copy_obj.copy_lines));

  assign p4_mask = slot_mask(p4_slots, p4_sig);

  // Line results kept per context
  logic                       res_we;
  logic      [     CTX_W-1:0] res_waddr;
  line_res_t                  res_wdata;
  logic      [LINE_RES_W-1:0] res_rdata;

  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(LINE_RES_W)
  ) u_res_ram (
      .clk  (clk),
      .we   (res_we),
      .waddr(res_waddr),
      .wdata(res_wdata),
      .re   (p4_valid),
      .raddr(p4_msg.ctx),
      .rdata(res_rdata)
  );

  // Line merge stage
  logic      [         STAMP_W-1:0] p5_stamp;
  logic      [SLOTS_PER_BUCKET-1:0] p5_mask;
  logic      [SLOTS_PER_BUCKET-1:0] p5_replay_mask;
  logic      [SLOTS_PER_BUCKET-1:0] p5_line_mask;
  logic                             p5_line_direct;
  logic                             p5_key_match;
  logic                             p5_sane;
  logic                             p5_live;
  logic      [     VALUE_LEN_W-1:0] p5_vlen;
  logic                             p5_line_v1;
  logic                             p5_line_v2;
  logic                             p5_is_version;
  logic                             p5_bypass_hit;
  line_res_t                        bypass_res;
  window_t                          bypass_v1_window;
  window_t                          bypass_v2_window;
  line_res_t                        p5_res_read;
  window_t                          p5_old_v1_window;
  window_t                          p5_old_v2_window;
  line_res_t                        p5_res_old;
  line_res_t                        p5_res_line;
  line_res_t                        p5_res;
  logic                             p5_seen;
  logic                             p5_line_ok;
  logic      [      SLOT_IDX_W-1:0] p5_cur_idx;
  logic                             p5_bucket_locked;
  logic      [       VERSION_W-1:0] p5_first_version;
  window_t                          p5_first_window;
  window_t                          p5_data_window;
  logic                             p5_window_first;
  logic                             p5_window_data;
  window_t                          p5_v1_window;
  window_t                          p5_v2_window;
  logic                             p5_copy;
  logic                             p5_copy_line;
  logic      [     LINE_ADDR_W-1:0] p5_copy_line_addr;
  logic      [     OBJ_LINES_W-1:0] p5_copy_slot_lines;
  logic      [         STAMP_W-1:0] p5_copy_stamp;
  logic                             p5_held;

  // Decode the merge selects a stage early, since the version decrement follows the merge
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      p5_valid      <= 1'b0;
      p5_replay     <= 1'b0;
      p5_copy       <= 1'b0;
      p5_bypass_hit <= 1'b0;
    end else begin
      p5_valid      <= p4_valid;
      p5_replay     <= p4_replay;
      p5_copy       <= p4_copy;
      p5_bypass_hit <= res_we && (res_waddr == p4_msg.ctx);
    end
  end

  always_ff @(posedge clk) begin
    p5_msg <= p4_msg;
    p5_stamp <= p4_stamp;
    p5_mask <= p4_mask;
    p5_key_match <= (&p4_chunk_eq) && p4_len_eq;
    p5_sane <= p4_live && p4_len_eq && p4_vlen_ok && p4_size_ok && (!p4_copy || p4_copy_header_ok);
    p5_live <= p4_live;
    p5_vlen <= p4_vlen;
    p5_cur_idx <= cur_idx_q[p4_msg.ctx];
    p5_line_v1 <= p4_msg.line_valid && (p4_msg.kind == RD_OBJECT || p4_msg.kind == RD_LINE0);
    p5_line_v2 <= p4_msg.line_valid && (p4_msg.kind == RD_VERSION);
    p5_is_version <= p4_msg.kind == RD_VERSION;
    p5_line_direct <= p4_msg.line_valid && (p4_msg.status == RS_OK) &&
        (p4_msg.kind == RD_BUCKET) && !(PUT_EN && p4_msg.meta.locked) && !p4_replay;
    p5_copy_line <= p4_copy && p4_msg.line_valid;
    p5_copy_line_addr <= p4_copy_obj.line_addr;
    p5_copy_slot_lines <= p4_copy_obj.slot_lines;
    p5_copy_stamp <= p4_copy_obj.stamp;
  end

  // Split the new versions ahead of the merge, with their own copies of the line selects
  // The selects drive every field of the merge, so the windows take registered copies to keep the
  // decrement off the loaded select.
  always_ff @(posedge clk) begin
    p5_data_window  <= version_window(p4_msg.data[VERSION_W-1:0]);
    p5_window_first <= p4_msg.line_valid && (p4_msg.kind == RD_OBJECT || p4_msg.kind == RD_LINE0);
    p5_window_data  <= p4_msg.line_valid && (p4_msg.kind == RD_VERSION);
  end

  // Forward the write of the previous cycle, which the RAM read missed
  assign p5_res_read = res_rdata;
  assign p5_res_old  = p5_bypass_hit ? bypass_res : p5_res_read;

  always_comb begin
    p5_res_line = p5_res_old;
    if (p5_line_v1) begin
      p5_res_line.v1        = p5_first_version;
      p5_res_line.stamp     = p5_stamp;
      p5_res_line.value_len = p5_vlen;
      p5_res_line.key_match = p5_key_match;
      p5_res_line.sane      = p5_sane;
      p5_res_line.live      = p5_live;
      p5_res_line.cached    = 1'b0;
    end
    if (p5_copy_line) begin
      p5_res_line.cached     = 1'b1;
      p5_res_line.line_addr  = p5_copy_line_addr;
      p5_res_line.lines      = p5_copy_slot_lines;
      p5_res_line.fill_stamp = p5_copy_stamp;
    end
    if (p5_line_v2) begin
      p5_res_line.v2 = p5_msg.data[31:0];
    end
  end

  // Check the new PUT object against the slot size and the first version against the condition
  // Only a PUT or DELETE reads these results, so a build without PUT leaves them unwritten.
  if (PUT_EN) begin : g_put_line
    logic                 p3_first_line;
    logic                 p4_fits;
    logic                 p4_conditional;
    logic                 p4_version_eq;
    logic [VERSION_W-1:0] p4_expected;
    logic [VERSION_W-1:0] p4_first_version;
    logic                 p5_fits;
    logic                 p5_mismatch;

    assign p3_first_line = p3_msg.line_valid && (p3_msg.kind == RD_LINE0) && p3_msg.meta.is_put &&
        !p3_msg.meta.locked;

    // Compare s with e as the condition leaves the key RAM
    always_ff @(posedge clk) begin
      p4_fits        <= (p3_msg.meta.new_lines <= p3_cur_lines) || p3_cond.is_delete;
      p4_conditional <= p3_first_line && p3_cond.conditional;
      p4_version_eq  <= p3_msg.data[VERSION_W-1:0] == p3_cond.expected;
      p4_expected    <= p3_cond.expected;
    end

    // Pick the reported version a stage ahead of the merge
    // An odd s means a host writer holds the lock, so the CAS compares with e instead.
    assign p4_first_version = (p4_conditional && p4_msg.data[0]) ? p4_expected :
        p4_msg.data[VERSION_W-1:0];

    always_ff @(posedge clk) begin
      p5_fits          <= p4_fits;
      p5_mismatch      <= p4_conditional && !p4_msg.data[0] && !p4_version_eq;
      p5_first_version <= p4_first_version;
      p5_first_window  <= version_window(p4_first_version);
    end

    always_comb begin
      p5_res = p5_res_line;
      if (p5_line_v1) begin
        p5_res.fits     = p5_fits;
        p5_res.mismatch = p5_mismatch;
      end
    end
  end else begin : g_no_put_line
    assign p5_first_version = p5_msg.data[VERSION_W-1:0];
    assign p5_first_window = p5_data_window;
    assign p5_res = p5_res_line;
  end

  // Split the versions of the merged line
  // The forwarded line keeps its windows from the write, so the decrement works on the RAM read
  // alone and the loaded bypass select comes after it.
  assign p5_old_v1_window = p5_bypass_hit ? bypass_v1_window : version_window(p5_res_read.v1);
  assign p5_old_v2_window = p5_bypass_hit ? bypass_v2_window : version_window(p5_res_read.v2);
  assign p5_v1_window = p5_window_first ? p5_first_window : p5_old_v1_window;
  assign p5_v2_window = p5_window_data ? p5_data_window : p5_old_v2_window;

  assign p5_line_ok = p5_msg.line_valid && (p5_msg.status == RS_OK);
  assign p5_bucket_ok = p5_line_ok && (p5_msg.kind == RD_BUCKET) && !p5_bucket_locked;
  assign res_we = p5_valid && p5_line_ok && (p5_msg.kind != RD_BUCKET);
  assign res_waddr = p5_msg.ctx;
  assign res_wdata = p5_res;
  assign p5_seen = p5_msg.line_valid || seen_q[p5_msg.ctx];

  always_ff @(posedge clk) begin
    bypass_res       <= res_wdata;
    bypass_v1_window <= p5_v1_window;
    bypass_v2_window <= p5_v2_window;
  end

  // Candidate and record match stage
  logic                             p6_valid;
  msg_ctl_t                         p6_msg;
  line_res_t                        p6_res;
  logic                             p6_seen;
  logic                             p6_read_ok;
  cand_t     [SLOTS_PER_BUCKET-1:0] p6_cands;
  slot_t     [SLOTS_PER_BUCKET-1:0] p5_cand_slots;
  logic      [SLOTS_PER_BUCKET-1:0] p6_remaining;
  logic      [      SLOT_IDX_W-1:0] p6_next_idx;
  logic                             p6_next_any;
  window_t                          p6_v1_window;
  window_t                          p6_vb_window;
  cand_t                            p6_cur;
  logic      [  NUM_LOCK_SLOTS-1:0] p6_rec_hit;
  logic      [                 1:0] p6_rec_step   [NUM_LOCK_SLOTS];

  // Take a bucket line's candidates from the line itself, which the RAM holds only from P5 on
  assign p5_cand_slots  = p5_line_direct ? p5_msg.data : cand_rdata;

  // Decide a replay on the leader's line as it leaves the RAM
  assign p5_replay_mask = slot_mask(cand_rdata, p5_msg.meta.sig);
  assign p5_line_mask   = p5_replay ? p5_replay_mask : p5_mask;

  logic p6_replay;
  logic p6_copy;
  logic p6_copied;
  logic [STAMP_W-1:0] p6_age;

  // Take the object of a copy or of a cached re-read from the line results
  assign p5_held = p5_copy || (p5_is_version && p5_msg.meta.cached);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      p6_valid  <= 1'b0;
      p6_replay <= 1'b0;
      p6_copy   <= 1'b0;
    end else begin
      p6_valid  <= p5_valid && p5_msg.done;
      p6_replay <= p5_replay;
      p6_copy   <= p5_copy;
    end
  end

  always_ff @(posedge clk) begin
    p6_msg <= '{ctx: p5_msg.ctx, kind: p5_msg.kind, meta: p5_msg.meta, status: p5_msg.status};
    // A bucket line writes the remaining mask in this same cycle
    p6_remaining <= p5_bucket_ok ? p5_line_mask : remaining_q[p5_msg.ctx];
    p6_res <= p5_res;
    p6_seen <= p5_seen;
    p6_v1_window <= p5_v1_window;
    p6_vb_window <= p5_is_version ? p5_v2_window : p5_v1_window;
    p6_cur.line_addr <= p5_held ? p5_res.line_addr : p5_cand_slots[p5_cur_idx].line_addr;
    p6_cur.lines <= p5_held ? p5_res.lines : p5_cand_slots[p5_cur_idx].lines;
    // Subtract the fill stamp here and compare with LIFETIME in the next stage
    // The fill stamp skips the write bypass, because only a copy writes it and the next message of
    // the context comes at least six cycles later.
    p6_age <= p5_stamp - p5_res_read.fill_stamp;
    p6_copied <= p5_copy_line;
    for (int slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
      p6_cands[slot].line_addr <= p5_cand_slots[slot].line_addr;
      p6_cands[slot].lines     <= p5_cand_slots[slot].lines;
    end
  end

  assign p6_read_ok = (p6_msg.status == RS_OK) && p6_seen;

  // Pick the lowest remaining candidate
  always_comb begin
    p6_next_idx = '0;
    p6_next_any = 1'b0;
    for (int slot = SLOTS_PER_BUCKET - 1; slot >= 0; slot--) begin
      if (p6_remaining[slot]) begin
        p6_next_idx = SLOT_IDX_W'(slot);
        p6_next_any = 1'b1;
      end
    end
  end

  // Sample the release of each record a cycle early
  // The stamp compare then starts at a register. A release not yet sampled excuses only a line 0
  // that arrived at least three cycles before it, as its stamp would. A record taken anew keeps
  // its old release for one cycle, which can only withhold an excuse.
  logic [NUM_LOCK_SLOTS-1:0] rec_released_q;
  logic [       STAMP_W-1:0] rec_release_stamp_q[NUM_LOCK_SLOTS];

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      rec_released_q <= '0;
    end else begin
      for (int rec = 0; rec < NUM_LOCK_SLOTS; rec++) begin
        rec_released_q[rec] <= lockrec.rec[rec].released;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int rec = 0; rec < NUM_LOCK_SLOTS; rec++) begin
      rec_release_stamp_q[rec] <= lockrec.rec[rec].release_stamp;
    end
  end

  // Match the read-only records, versions v to v+2 and line 0 before the release
  always_comb begin
    for (int rec = 0; rec < NUM_LOCK_SLOTS; rec++) begin
      logic               near_v1;
      logic               near_vb;
      logic [STAMP_W-1:0] age;
      near_v1 = in_window(p6_v1_window, lockrec.rec[rec].version);
      near_vb = in_window(p6_vb_window, lockrec.rec[rec].version);
      age = p6_res.stamp - rec_release_stamp_q[rec];
      p6_rec_hit[rec] = lockrec.rec[rec].valid &&
          (lockrec.rec[rec].line_addr == p6_cur.line_addr) && near_v1 && near_vb &&
          (!rec_released_q[rec] || age[STAMP_W-1]);
      p6_rec_step[rec] = p6_v1_window.low - lockrec.rec[rec].version[1:0];
    end
  end

  // Search a DELETE's bucket read under the lock for the held object
  logic                  p7_hold_found;
  logic [SLOT_IDX_W-1:0] p7_hold_slot;

  if (PUT_EN) begin : g_delete_search
    ukv_val_search u_search (
        .clk             (clk),
        .hold            (lockrec.hold),
        .p3_ctx          (p3_msg.ctx),
        .p4_slots        (p4_slots),
        .p5_line_valid   (p5_msg.line_valid),
        .p5_locked       (p5_msg.meta.locked),
        .p5_kind         (p5_msg.kind),
        .p5_bucket_locked(p5_bucket_locked),
        .p7_hold_found   (p7_hold_found),
        .p7_hold_slot    (p7_hold_slot)
    );
  end else begin : g_no_delete_search
    assign p5_bucket_locked = 1'b0;
    assign p7_hold_found    = 1'b0;
    assign p7_hold_slot     = '0;
  end

  // Decision stage
  logic                             p7_valid;
  msg_ctl_t                         p7_msg;
  line_res_t                        p7_res;
  logic                             p7_read_ok;
  cand_t                            p7_cur;
  cand_t                            p7_next;
  logic      [      SLOT_IDX_W-1:0] p7_next_idx;
  logic                             p7_next_any;
  logic      [SLOTS_PER_BUCKET-1:0] p7_remaining;
  logic                             p7_rec_ok;
  logic      [  NUM_LOCK_SLOTS-1:0] p7_rec_hit;
  logic      [                 1:0] p7_rec_step    [NUM_LOCK_SLOTS];
  logic      [       VERSION_W-1:0] p7_v1_plus1;
  logic      [       VERSION_W-1:0] p7_v1_plus2;
  logic                             p7_rec_step0;
  logic                             p7_rec_step1;
  logic      [       VERSION_W-1:0] p7_rec_version;

  logic                             p7_replay;
  logic                             p7_copy;
  logic                             p7_copied;
  logic                             p7_young;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      p7_valid  <= 1'b0;
      p7_replay <= 1'b0;
      p7_copy   <= 1'b0;
    end else begin
      p7_valid  <= p6_valid;
      p7_replay <= p6_replay;
      p7_copy   <= p6_copy;
    end
  end

  always_ff @(posedge clk) begin
    p7_msg       <= p6_msg;
    p7_res       <= p6_res;
    p7_read_ok   <= p6_read_ok;
    p7_cur       <= p6_cur;
    p7_next      <= p6_cands[p6_next_idx];
    p7_next_idx  <= p6_next_idx;
    p7_next_any  <= p6_next_any;
    p7_remaining <= p6_remaining;
    p7_rec_hit   <= p6_rec_hit;
    p7_rec_step  <= p6_rec_step;
    p7_v1_plus1  <= p6_res.v1 + 1'b1;
    p7_v1_plus2  <= p6_res.v1 + VERSION_W'(2);
    p7_young     <= p6_age < cfg.cfg.lifetime;
    p7_copied    <= p6_copied;
  end

  assign p7_rec_ok = |p7_rec_hit;

  // Report the version that an excusing record's release writes
  // A hit record lies 0 to 2 below v1, so its version + 2 is v1 + 2 less that step, and the sums
  // are ready a stage early. When several records excuse the attempt, the newest one is taken.
  always_comb begin
    p7_rec_step0 = 1'b0;
    p7_rec_step1 = 1'b0;
    for (int rec = 0; rec < NUM_LOCK_SLOTS; rec++) begin
      p7_rec_step0 = p7_rec_step0 || (p7_rec_hit[rec] && p7_rec_step[rec] == 2'd0);
      p7_rec_step1 = p7_rec_step1 || (p7_rec_hit[rec] && p7_rec_step[rec] == 2'd1);
    end
  end

  assign p7_rec_version = p7_rec_step0 ? p7_v1_plus2 : p7_rec_step1 ? p7_v1_plus1 : p7_res.v1;

  // Choose the verdict
  logic     p7_key_mismatch;
  action_e  p7_action;
  verdict_t p7_verdict;

  ukv_val_decide #(
      .PUT_EN(PUT_EN)
  ) u_decide (
      .p7_msg           (p7_msg),
      .p7_copy          (p7_copy),
      .p7_copied        (p7_copied),
      .p7_young         (p7_young),
      .p7_res           (p7_res),
      .p7_read_ok       (p7_read_ok),
      .p7_cur           (p7_cur),
      .p7_next          (p7_next),
      .p7_next_any      (p7_next_any),
      .p7_rec_ok        (p7_rec_ok),
      .p7_rec_version   (p7_rec_version),
      .p7_hold_found    (p7_hold_found),
      .p7_hold_slot     (p7_hold_slot),
      .p7_attempt_stored(attempt_q[p7_msg.ctx]),
      .retry_budget     (cfg.cfg.retry_budget),
      .p7_action        (p7_action),
      .p7_verdict       (p7_verdict),
      .p7_key_mismatch  (p7_key_mismatch)
  );

  // Update the per-context state
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      seen_q <= '0;
    end else if (p5_valid) begin
      if (p5_msg.done) begin
        seen_q[p5_msg.ctx] <= 1'b0;
      end else if (p5_msg.line_valid) begin
        seen_q[p5_msg.ctx] <= 1'b1;
      end
    end
  end

  // Decision state is written before any later command of the context can arrive
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        remaining_q[ctx] <= '0;
        cur_idx_q[ctx]   <= '0;
        cur_lines_q[ctx] <= '0;
        attempt_q[ctx]   <= '0;
      end
    end else begin
      if (p5_valid && p5_bucket_ok) begin
        remaining_q[p5_msg.ctx] <= p5_line_mask;
      end
      if (p7_valid) begin
        attempt_q[p7_msg.ctx] <= p7_verdict.attempt;
        // Same as a VD_CANDIDATE verdict, without the retry budget in front
        if (p7_action == ACT_NEXT && p7_next_any) begin
          remaining_q[p7_msg.ctx] <= p7_remaining & ~(SLOTS_PER_BUCKET'(1) << p7_next_idx);
          cur_idx_q[p7_msg.ctx]   <= p7_next_idx;
          cur_lines_q[p7_msg.ctx] <= p7_next.lines;
        end
      end
    end
  end

  // Verdict and statistics outputs
  logic     verdict_valid_q;
  verdict_t verdict_q;
  logic     stat_fail_q;
  logic     stat_mismatch_q;
  logic     stat_shared_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      verdict_valid_q <= 1'b0;
      stat_fail_q     <= 1'b0;
      stat_mismatch_q <= 1'b0;
      stat_shared_q   <= 1'b0;
    end else begin
      verdict_valid_q <= p7_valid;
      stat_fail_q     <= p7_valid && (p7_action == ACT_FAIL);
      stat_mismatch_q <= p7_valid && p7_key_mismatch;
      stat_shared_q   <= p7_valid && p7_replay;
    end
  end

  always_ff @(posedge clk) begin
    verdict_q <= p7_verdict;
  end

  // Drive the outputs
  // The registers run on through the first cycle of reset, so the verdict valid is gated with
  // rst_n. The counter pulses are left ungated, because the register unit drops every pulse that
  // arrives in reset.
  assign verdict.valid   = rst_n && verdict_valid_q;
  assign verdict.verdict = verdict_q;

  always_comb begin
    evt.stat_inc = '0;
    evt.stat_inc[STAT_ATTEMPT_FAIL] = stat_fail_q;
    evt.stat_inc[STAT_KEY_MISMATCH] = stat_mismatch_q;
    evt.stat_inc[STAT_BUCKET_SHARED] = stat_shared_q;
  end

  assign evt.err_valid = 1'b0;
  assign evt.err = '0;
  assign evt.inflight_inc = 1'b0;
  assign evt.inflight_inc_table = '0;
  assign evt.inflight_dec = 1'b0;
  assign evt.inflight_dec_table = '0;

endmodule
