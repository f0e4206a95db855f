// Frame checks and admission

module ukv_rx_check
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES,
    parameter int unsigned BEAT_W = 11,
    parameter int unsigned SEQ_W = 8,
    localparam int unsigned KEY_HIGH_BYTES = FRAME_VALUE_OFFSET - BE_W
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              port_rst_n,
    input  logic                                              snap_valid,
    input  logic            [          DATA_W-1:0]            snap_beat0,
    input  logic            [8*KEY_HIGH_BYTES-1:0]            snap_key_high,
    input  logic            [       BATCH_MAX-1:1][KEY_W-1:0] snap_keys,
    input  logic            [          BEAT_W-1:0]            snap_beat,
    input  logic            [            BE_W-1:0]            snap_keep,
    input  logic                                              snap_error,
    input  logic            [           CTX_W-1:0]            snap_ctx,
    input  logic            [           SEQ_W-1:0]            snap_seq,
    input  logic                                              udp_valid,
    input  logic                                              udp_ok,
    input  logic            [           SEQ_W-1:0]            done_seq,
    input  logic                                              claimed,
    output logic                                              room,
    output logic                                              batch_claim,
    output logic                                              batch_done,
           ukv_cfg_if.unit                                    cfg,
           ukv_admit_if.rx                                    admit,
           ukv_event_if.src                                   evt
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 2);
  localparam int unsigned LEN_W = BEAT_W + LINE_SHIFT + 1;
  localparam int unsigned REQUEST_BYTES = FRAME_VALUE_OFFSET;
  localparam int unsigned UDP_MIN = UDP_HDR_BYTES + KV_HDR_BYTES + KEY_BYTES;
  localparam int unsigned KEY_LOW_BYTES = BE_W - FRAME_KEY_OFFSET;
  localparam int unsigned IP_START = ETH_HDR_BYTES;
  localparam int unsigned UDP_START = ETH_HDR_BYTES + IP_HDR_BYTES;
  localparam int unsigned KV_START = FRAME_KV_OFFSET;
  localparam int unsigned LENGTHS_START = KV_START + 8;
  localparam int unsigned BATCH_UDP_BASE = UDP_HDR_BYTES + KV_HDR_BYTES;
  localparam int unsigned STRIDE_SHIFT = $clog2(BATCH_KEY_STRIDE);

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_WAIT,
    ISSUE_CLAIM,
    ISSUE_KEYS
  } issue_e;

  typedef logic [STAT_DROP_KEY_LEN:STAT_DROP_RUNT] fail_t;

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    reply_t                 reply;
    logic [KEY_REC_W-1:0]   key_rec;
    logic                   is_get;
    logic                   is_put;
    logic                   is_delete;
    logic                   is_multi;
    logic                   counted;
    logic                   table_ok;
    logic [GEOM_MAX-1:0]    mask;
    logic [GEOM_W-1:0]      geom;
    logic [BATCH_IDX_W-1:0] slot;
    logic                   last;
    cond_t                  cond;
    logic [TABLE_W-1:0]     table_id;
    logic [OBJ_LINES_W-1:0] new_lines;
    status_e                status;
    logic [SEQ_W-1:0]       seq;
    logic                   csum_zero;
    fail_t                  fail;
  } desc_t;

  typedef struct packed {
    admit_t               admit;
    logic [KEY_REC_W-1:0] key_rec;
    reply_t               reply;
  } entry_t;

  localparam int unsigned QUEUE_W = PUT_EN ? $bits(entry_t) + COND_W : $bits(entry_t);

  // Snapshot of the frame at its last beat
  logic                                         d3_valid;
  logic    [          DATA_W-1:0]               d3_beat0;
  logic    [8*KEY_HIGH_BYTES-1:0]               d3_key_high;
  logic    [          BEAT_W-1:0]               d3_beat;
  logic    [            BE_W-1:0]               d3_keep;
  logic                                         d3_error;
  logic    [           SEQ_W-1:0]               d3_seq;
  logic                                         d3_batch;
  logic    [     BATCH_CNT_W-1:0]               d3_count;
  logic    [     BATCH_IDX_W-1:0]               d3_slot;
  logic                                         d3_last;
  logic    [       BATCH_MAX-1:0][   CTX_W-1:0] slot_ctx;
  issue_e                                       issue_state;
  logic    [     BATCH_IDX_W-1:0]               claim_slot;
  logic    [     BATCH_CNT_W-1:0]               extra_count;
  logic                                         batch_go;
  logic                                         claim_taken;
  logic                                         snap_batch;
  logic    [     BATCH_CNT_W-1:0]               snap_count;

  // Fields of the first beat
  logic    [                47:0]               dst_mac;
  logic    [                15:0]               ethertype;
  logic    [                 7:0]               version_ihl;
  logic    [                15:0]               total_len;
  logic    [                15:0]               fragment;
  logic    [                 7:0]               protocol;
  logic    [                31:0]               dst_ip;
  logic    [                15:0]               dst_port;
  logic    [                15:0]               udp_len;
  logic    [                15:0]               udp_csum;
  logic    [                15:0]               magic;
  logic    [                 7:0]               opcode;
  logic    [                 7:0]               table_byte;
  logic    [                 7:0]               key_len;
  logic    [                 7:0]               flags;
  logic    [       VERSION_W-1:0]               expected;
  logic    [                15:0]               value_len;
  logic    [           KEY_W-1:0]               key;
  logic    [           KEY_W-1:0]               key_masked;
  logic    [           LEN_W-1:0]               keep_count;
  logic                                         is_get;
  logic                                         is_put;
  logic                                         is_delete;
  logic                                         is_multi;
  logic    [       BATCH_MAX-1:0][         7:0] key_lens;
  logic    [       BATCH_MAX-1:0]               key_len_bad;
  logic                                         batch_len_ok;
  logic    [       BATCH_MAX-1:0][   KEY_W-1:0] slot_key;
  cond_t                                        cond;
  logic                                         table_present;
  logic                                         table_enable;
  logic                                         table_put_enable;
  logic                                         table_delete_enable;
  logic                                         d5_valid;
  // Queue occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [         COUNT_W-1:0]               queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  status_e                                      status;
  logic    [                 9:0][        15:0] ip_word;
  logic    [                15:0][        15:0] ip_tree_in;

  desc_t                                        d4;
  logic    [           LEN_W-1:0]               d4_frame_len;
  logic    [                15:0]               d4_total_len;
  logic    [                15:0]               d4_udp_len;
  logic    [                15:0]               d4_value_len;
  logic                                         d4_batch_len_ok;
  logic    [           LEN_W-1:0]               frame_expect;
  logic                                         runt;
  logic                                         length_bad;

  desc_t                                        d5;
  logic    [                19:0]               ip_sum;
  logic    [                16:0]               ip_fold_low;
  logic    [                15:0]               ip_fold;

  desc_t                                        d6;
  logic                                         d6_valid;
  logic    [          HASH_W-1:0]               d6_hash;
  desc_t                                        d7;
  logic                                         d7_valid;
  logic    [          HASH_W-1:0]               d7_hash;
  desc_t                                        d8;
  logic                                         d8_valid;
  logic    [          HASH_W-1:0]               d8_hash;

  logic    [       BATCH_MAX-2:0][GEOM_MAX-1:0] hash_seen;
  logic    [       BATCH_MAX-2:0][GEOM_MAX-1:0] d8_diff;
  logic    [       BATCH_MAX-2:0]               same_bucket;
  logic    [     BATCH_IDX_W-1:0]               group;
  logic    [                 7:0]               snap_table_byte;
  logic                                         snap_present;
  logic                                         snap_enable;
  logic    [          GEOM_W-1:0]               snap_geom;
  logic                                         snap_take;
  logic                                         snap_table_ok;
  logic    [       BATCH_CNT_W:0]               inflight_pending;
  logic    [         TABLE_W-1:0]               inflight_table;
  logic    [        GEOM_MAX-1:0]               snap_mask;
  logic    [          GEOM_W-1:0]               snap_geom_q;
  logic                                         udp_ok_hold;
  logic                                         udp_pass;
  status_e                                      entry_status;

  fail_t                                        fail;
  fail_t                                        first_fail;
  logic                                         drop;
  entry_t                                       entry;
  logic                                         head_valid;
  entry_t                                       head;
  logic                                         head_ready;
  logic                                         pop;
  logic    [        CREDIT_W-1:0]               credits;
  logic                                         admit_valid_q;
  logic    [       NUM_STATS-1:0]               stat_next;

  function automatic logic [15:0] field16(input logic [DATA_W-1:0] data, input int unsigned at);
    return {data[8*at+:8], data[8*(at+1)+:8]};
  endfunction

  function automatic logic [31:0] field32(input logic [DATA_W-1:0] data, input int unsigned at);
    return {field16(data, at), field16(data, at + 2)};
  endfunction

  // A batch is K keys behind a UDP length of 24 + 32K, with K from 1 to BATCH_MAX
  function automatic logic batch_length_ok(input logic [15:0] udp_length);
    logic [15:0] keys;
    keys = udp_length >> STRIDE_SHIFT;
    return (udp_length[STRIDE_SHIFT-1:0] == STRIDE_SHIFT'(BATCH_UDP_BASE)) && (keys != '0) &&
        (keys <= 16'(BATCH_MAX));
  endfunction

  // Count the keys to issue, one for every frame but a MULTI_GET of two beats or more with a
  // good length. Any other MULTI_GET fails a length check and is dropped.
  assign snap_batch = (snap_beat0[8*(KV_START+2)+:8] == OP_MULTI_GET) && (snap_beat != '0);
  assign snap_count = (snap_batch && batch_length_ok(
      field16(snap_beat0, UDP_START + 4)
  )) ? BATCH_CNT_W'(field16(
      snap_beat0, UDP_START + 4
  ) >> STRIDE_SHIFT) : BATCH_CNT_W'(1);

  // Capture the frame at its last beat
  always_ff @(posedge clk) begin
    if (snap_valid) begin
      d3_beat0    <= snap_beat0;
      d3_key_high <= snap_key_high;
      d3_beat     <= snap_beat;
      d3_keep     <= snap_keep;
      d3_error    <= snap_error;
      d3_seq      <= snap_seq;
      d3_batch    <= snap_batch;
      d3_count    <= snap_count;
    end
  end

  // Keep the context of each key, the first claimed at the frame start
  always_ff @(posedge clk) begin
    if (snap_valid) begin
      slot_ctx[0] <= snap_ctx;
    end
    if (claim_taken) begin
      slot_ctx[claim_slot] <= admit.free_ctx;
    end
  end

  // Issue the keys of a batch on consecutive cycles once every context is claimed. The
  // claims start only when the free contexts and the credits cover the whole batch, and
  // nothing else claims meanwhile, so each claim finds an offer.
  assign extra_count = d3_count - 1'b1;
  assign batch_go = (admit.free_count >= (CTX_W + 1)'(extra_count)) &&
      (credits >= CREDIT_W'(extra_count));
  assign claim_taken = batch_claim && admit.free_valid;
  assign d3_last = (BATCH_CNT_W'(d3_slot) == extra_count);
  assign batch_done = d3_valid && d3_last && d3_batch;

  // The issue states are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic issue_idle;
  logic issue_wait;
  /* verilator lint_on UNUSEDSIGNAL */
  assign issue_idle = (issue_state == ISSUE_IDLE);
  assign issue_wait = (issue_state == ISSUE_WAIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_state <= ISSUE_IDLE;
      d3_valid    <= 1'b0;
      d3_slot     <= '0;
      claim_slot  <= '0;
      batch_claim <= 1'b0;
    end else begin
      case (issue_state)
        ISSUE_IDLE: begin
          d3_valid <= snap_valid && (snap_count == BATCH_CNT_W'(1));
          if (snap_valid && snap_count != BATCH_CNT_W'(1)) begin
            issue_state <= ISSUE_WAIT;
          end
        end
        ISSUE_WAIT: begin
          if (batch_go) begin
            issue_state <= ISSUE_CLAIM;
            claim_slot  <= BATCH_IDX_W'(1);
            batch_claim <= 1'b1;
          end
        end
        ISSUE_CLAIM: begin
          if (claim_taken) begin
            claim_slot <= claim_slot + 1'b1;
            if (BATCH_CNT_W'(claim_slot) == extra_count) begin
              issue_state <= ISSUE_KEYS;
              batch_claim <= 1'b0;
              d3_valid    <= 1'b1;
            end
          end
        end
        ISSUE_KEYS: begin
          if (d3_last) begin
            issue_state <= ISSUE_IDLE;
            d3_valid    <= 1'b0;
            d3_slot     <= '0;
          end else begin
            d3_slot <= d3_slot + 1'b1;
          end
        end
        default: issue_state <= ISSUE_IDLE;
      endcase
    end
  end

  // Extract the header fields
  assign dst_mac     = {field32(d3_beat0, 0), field16(d3_beat0, 4)};
  assign ethertype   = field16(d3_beat0, 12);
  assign version_ihl = d3_beat0[8*IP_START+:8];
  assign total_len   = field16(d3_beat0, IP_START + 2);
  assign fragment    = field16(d3_beat0, IP_START + 6) & 16'h3FFF;
  assign protocol    = d3_beat0[8*(IP_START+9)+:8];
  assign dst_ip      = field32(d3_beat0, IP_START + 16);
  assign dst_port    = field16(d3_beat0, UDP_START + 2);
  assign udp_len     = field16(d3_beat0, UDP_START + 4);
  assign udp_csum    = field16(d3_beat0, UDP_START + 6);
  assign magic       = field16(d3_beat0, KV_START);
  assign opcode      = d3_beat0[8*(KV_START+2)+:8];
  assign table_byte  = d3_beat0[8*(KV_START+3)+:8];
  assign flags       = d3_beat0[8*(KV_START+9)+:8];
  assign value_len   = field16(d3_beat0, KV_START + 10);
  assign expected    = field32(d3_beat0, KV_START + 12);

  // Pick the key of the slot and its length
  always_comb begin
    slot_key[0] = {d3_key_high, d3_beat0[DATA_W-1-:8*KEY_LOW_BYTES]};
    for (int i = 1; i < BATCH_MAX; i++) begin
      slot_key[i] = snap_keys[i];
    end
    for (int i = 0; i < BATCH_MAX; i++) begin
      key_lens[i] = d3_beat0[8*(LENGTHS_START+i)+:8];
    end
  end

  assign key = slot_key[d3_slot];
  assign key_len = key_lens[d3_slot];

  // Zero the key bytes past the key length
  always_comb begin
    for (int i = 0; i < KEY_BYTES; i++) begin
      key_masked[8*i+:8] = (8'(i) < key_len) ? key[8*i+:8] : 8'h00;
    end
  end

  // Check the lengths of the present and the absent keys of a batch
  always_comb begin
    for (int i = 0; i < BATCH_MAX; i++) begin
      if (BATCH_CNT_W'(i) < d3_count) begin
        key_len_bad[i] = (key_lens[i] == 8'd0) || (key_lens[i] > 8'(KEY_BYTES));
      end else begin
        key_len_bad[i] = (key_lens[i] != 8'd0);
      end
    end
  end

  assign batch_len_ok = batch_length_ok(udp_len);

  // Count the bytes of the last beat
  always_comb begin
    keep_count = '0;
    for (int i = 0; i < BE_W; i++) begin
      keep_count = keep_count + LEN_W'(d3_keep[i]);
    end
  end

  // Pick the early status
  assign is_get = (opcode == OP_GET);
  assign is_put = (opcode == OP_PUT);
  assign is_delete = (opcode == OP_DELETE);
  assign is_multi = (opcode == OP_MULTI_GET);
  assign table_present = (32'(table_byte) < TABLES);

  if (TABLES == 1) begin : g_one_table
    assign table_enable        = cfg.cfg.tables[0].enable;
    assign table_put_enable    = cfg.cfg.tables[0].put_enable;
    assign table_delete_enable = cfg.cfg.tables[0].delete_enable;
  end else begin : g_tables
    assign table_enable        = cfg.cfg.tables[table_byte[TABLE_W-1:0]].enable;
    assign table_put_enable    = cfg.cfg.tables[table_byte[TABLE_W-1:0]].put_enable;
    assign table_delete_enable = cfg.cfg.tables[table_byte[TABLE_W-1:0]].delete_enable;
  end

  // Size the image of a PUT, read the condition of a PUT or DELETE
  logic                   put_ok;
  logic                   delete_ok;
  logic                   put_too_large;
  logic                   expected_odd;
  logic [OBJ_LINES_W-1:0] put_new_lines;

  if (PUT_EN) begin : g_put
    logic conditional;

    assign put_ok = table_present && table_put_enable;
    assign delete_ok = table_present && table_delete_enable;
    assign put_too_large = (value_len > 16'(VALUE_MAX_BYTES));
    assign put_new_lines = put_too_large ? '0 :
        OBJ_LINES_W'((value_len + 16'(OBJ_VALUE_OFFSET + LINE_BYTES - 1)) >> LINE_SHIFT);
    assign conditional = flags[REQ_FLAG_IF_VERSION] && (is_put || is_delete);
    assign expected_odd = conditional && expected[0];
    assign cond = '{
            is_delete: is_delete,
            conditional: conditional,
            expected: conditional ? expected : '0
        };
  end else begin : g_no_put
    logic unused_put;
    assign unused_put    = ^{table_put_enable, table_delete_enable, flags, expected};
    assign put_ok        = 1'b0;
    assign delete_ok     = 1'b0;
    assign put_too_large = 1'b0;
    assign put_new_lines = '0;
    assign expected_odd  = 1'b0;
    assign cond          = '0;
  end

  // An odd expected version is answered before the table check, because no committed
  // version is odd and the CAS must never compare against one
  always_comb begin
    if (!is_get && !is_put && !is_delete && !is_multi) begin
      status = ST_UNSUPPORTED;
    end else if (is_put && !put_ok) begin
      status = ST_UNSUPPORTED;
    end else if (is_delete && !delete_ok) begin
      status = ST_UNSUPPORTED;
    end else if (is_put && put_too_large) begin
      status = ST_TOO_LARGE;
    end else if (expected_odd) begin
      status = ST_MISMATCH;
    end else if (!table_present || !table_enable) begin
      status = ST_BAD_TABLE;
    end else begin
      status = ST_OK;
    end
  end

  // Sum the IP header words
  always_comb begin
    for (int w = 0; w < 10; w++) begin
      ip_word[w] = field16(d3_beat0, IP_START + 2 * w);
    end
    ip_tree_in = {96'h0, ip_word};
  end

  ukv_sum #(
      .WORDS (16),
      .SIDE_W(1)
  ) u_ip_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .word    (ip_tree_in),
      .side_in (d3_valid),
      .sum     (ip_sum),
      .side_out(d5_valid)
  );

  // Register the field checks
  always_ff @(posedge clk) begin
    d4.ctx <= slot_ctx[d3_slot];
    d4.reply <= '{
        mac: {field32(d3_beat0, 6), field16(d3_beat0, 10)},
        ip: field32(d3_beat0, IP_START + 12),
        port: field16(d3_beat0, UDP_START),
        request_id: field32(d3_beat0, KV_START + 4),
        opcode: opcode,
        table_id: table_byte,
        index: d3_slot
    };
    d4.key_rec <= {key_len, key_masked};
    d4.is_get <= is_get;
    d4.is_put <= is_put;
    d4.is_delete <= is_delete;
    d4.is_multi <= is_multi;
    d4.counted <= d3_batch;
    d4.table_ok <= snap_table_ok;
    d4.mask <= snap_mask;
    d4.geom <= snap_geom_q;
    d4.slot <= d3_slot;
    d4.last <= d3_last;
    d4.cond <= cond;
    d4.table_id <= table_byte[TABLE_W-1:0];
    d4.new_lines <= is_put ? put_new_lines : '0;
    d4.status <= status;
    d4.seq <= d3_seq;
    d4.csum_zero <= (udp_csum == 16'h0000);
    d4.fail <= '0;
    d4.fail[STAT_DROP_MAC_ERROR] <= d3_error;
    d4.fail[STAT_DROP_ETHERTYPE] <= (ethertype != ETHERTYPE_IPV4);
    d4.fail[STAT_DROP_IP_HEADER] <= (version_ihl != 8'h45);
    d4.fail[STAT_DROP_FRAGMENT] <= (fragment != '0);
    d4.fail[STAT_DROP_DST_MAC] <= (dst_mac != cfg.cfg.mac);
    d4.fail[STAT_DROP_DST_IP] <= (dst_ip != cfg.cfg.ip);
    d4.fail[STAT_DROP_PROTOCOL] <= (protocol != IP_PROTO_UDP);
    d4.fail[STAT_DROP_UDP_PORT] <= (dst_port != cfg.cfg.udp_port);
    d4.fail[STAT_DROP_MAGIC] <= (magic != KV_MAGIC);
    d4.fail[STAT_DROP_KEY_LEN] <= is_multi ? (key_len_bad != '0) :
        (key_len == 8'd0) || (key_len > 8'(KEY_BYTES));
    d4_frame_len <= {d3_beat, LINE_SHIFT'(0)} + keep_count;
    d4_total_len <= total_len;
    d4_udp_len <= udp_len;
    d4_value_len <= value_len;
    d4_batch_len_ok <= batch_len_ok;
  end

  // Check the lengths
  assign frame_expect = LEN_W'(d4_total_len) + LEN_W'(ETH_HDR_BYTES);

  assign runt = (d4_frame_len < LEN_W'(REQUEST_BYTES)) || (d4_frame_len < frame_expect);
  assign length_bad = (d4_frame_len != frame_expect) ||
      (17'(d4_udp_len) + 17'(IP_HDR_BYTES) != 17'(d4_total_len)) ||
      (d4_udp_len < 16'(UDP_MIN)) ||
      ((d4.is_get || d4.is_delete) && d4_udp_len != 16'(UDP_MIN)) ||
      (d4.is_put && 17'(d4_udp_len) != 17'(UDP_MIN) + 17'(d4_value_len)) ||
      (d4.is_multi && !d4_batch_len_ok);

  always_ff @(posedge clk) begin
    d5 <= d4;
    d5.fail[STAT_DROP_RUNT] <= runt;
    d5.fail[STAT_DROP_LENGTH] <= length_bad;
  end

  // Hash the key
  ukv_rx_crc u_crc (
      .clk    (clk),
      .key_rec(d4.key_rec),
      .hash   (d6_hash)
  );

  // Fold the IP header sum
  assign ip_fold_low = 17'(ip_sum[15:0]) + 17'(ip_sum[19:16]);
  assign ip_fold = ip_fold_low[15:0] + 16'(ip_fold_low[16]);

  always_ff @(posedge clk) begin
    d6 <= d5;
    d6.fail[STAT_DROP_IP_CSUM] <= (ip_fold != 16'hFFFF);
    d7 <= d6;
    d7_hash <= d6_hash;
    d8 <= d7;
    d8_hash <= d7_hash;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d6_valid <= 1'b0;
      d7_valid <= 1'b0;
      d8_valid <= 1'b0;
    end else begin
      d6_valid <= d5_valid;
      d7_valid <= d6_valid;
      d8_valid <= d7_valid;
    end
  end

  // Compare each key's hash with those of the batch's earlier keys, a stage ahead of the
  // geometry mask
  always_ff @(posedge clk) begin
    for (int j = 0; j < BATCH_MAX - 1; j++) begin
      d8_diff[j] <= d7_hash[GEOM_MAX-1:0] ^ hash_seen[j];
    end
    if (d7_valid && d7.slot != BATCH_IDX_W'(BATCH_MAX - 1)) begin
      hash_seen[d7.slot] <= d7_hash[GEOM_MAX-1:0];
    end
  end

  // Take the batch's descriptor snapshot as the frame enters the checks, before it waits for
  // contexts. Every key's status and bucket use it, and the batch counts in flight from it, so
  // a table that software reconfigures while the batch waits cannot split it. The geometry goes
  // with each key to the context unit, which forms every bucket address of the key from it.
  assign snap_table_byte = snap_beat0[8*(KV_START+3)+:8];
  assign snap_present = (32'(snap_table_byte) < TABLES);
  assign snap_take = snap_valid && snap_batch;

  if (TABLES == 1) begin : g_one_snap
    assign snap_enable = cfg.cfg.tables[0].enable;
    assign snap_geom   = cfg.cfg.tables[0].geom;
  end else begin : g_snap
    assign snap_enable = cfg.cfg.tables[snap_table_byte[TABLE_W-1:0]].enable;
    assign snap_geom   = cfg.cfg.tables[snap_table_byte[TABLE_W-1:0]].geom;
  end

  always_ff @(posedge clk) begin
    if (snap_take) begin
      snap_table_ok <= snap_present && snap_enable;
      snap_mask     <= ~({GEOM_MAX{1'b1}} << snap_geom);
      snap_geom_q   <= snap_geom;
    end
  end

  // The snapshot travels with the keys, because the next frame may take its own while this
  // batch's last keys are still between D4 and D8
  assign entry_status = !d8.is_multi ? d8.status : d8.table_ok ? ST_OK : ST_BAD_TABLE;

  // Group each key with the batch's first key in the same bucket
  always_comb begin
    for (int j = 0; j < BATCH_MAX - 1; j++) begin
      same_bucket[j] = (d8.slot > BATCH_IDX_W'(j)) && ((d8_diff[j] & d8.mask) == '0);
    end
    group = d8.slot;
    for (int j = BATCH_MAX - 2; j >= 0; j--) begin
      if (same_bucket[j]) begin
        group = BATCH_IDX_W'(j);
      end
    end
  end

  // Keep the datagram check of a batch, whose keys reach this stage after the sum
  always_ff @(posedge clk) begin
    if (udp_valid) begin
      udp_ok_hold <= udp_ok;
    end
  end

  assign udp_pass = udp_valid ? udp_ok : udp_ok_hold;

  // Count the first failing check only
  always_comb begin
    fail = d8.fail;
    fail[STAT_DROP_UDP_CSUM] = !d8.csum_zero && !udp_pass;
    first_fail = fail & (~fail + 1'b1);
  end

  assign drop = (fail != '0);

  always_comb begin
    stat_next = '0;
    if (d8_valid) begin
      stat_next[STAT_RX_FRAMES] = (d8.slot == '0);
      stat_next[STAT_DROP_KEY_LEN:STAT_DROP_RUNT] = (d8.slot == '0) ? first_fail : '0;
      stat_next[STAT_GET_REQUESTS] = !drop && (d8.is_get || d8.is_multi);
      stat_next[STAT_PUT_REQUESTS] = !drop && d8.is_put;
      stat_next[STAT_DELETE_REQUESTS] = !drop && d8.is_delete;
      stat_next[STAT_MGET_FRAMES] = !drop && d8.is_multi && (d8.slot == '0);
      stat_next[STAT_MGET_KEYS] = !drop && d8.is_multi;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.stat_inc <= '0;
    end else begin
      evt.stat_inc <= stat_next;
    end
  end

  // Count every key of a batch in flight from the snapshot, an answer at once included,
  // because the context unit leaves batches to this count and takes each answer off. The keys
  // are counted one per cycle from the snapshot and taken off again as a dropped frame passes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_pending <= '0;
      evt.inflight_inc <= 1'b0;
      evt.inflight_dec <= 1'b0;
    end else begin
      inflight_pending <= inflight_pending - (BATCH_CNT_W + 1)'(inflight_pending != '0) +
          (snap_take ? (BATCH_CNT_W + 1)'(snap_count) : '0);
      evt.inflight_inc <= (inflight_pending != '0);
      evt.inflight_dec <= d8_valid && d8.counted && drop;
    end
    if (snap_take) begin
      inflight_table <= snap_table_byte[TABLE_W-1:0];
    end
    evt.inflight_inc_table <= inflight_table;
    evt.inflight_dec_table <= d8.table_id;
  end

  assign evt.err_valid = 1'b0;
  assign evt.err = '0;

  // Queue the request until its image lines are written
  always_comb begin
    entry.admit = '{
        ctx: d8.ctx,
        drop: drop,
        is_put: d8.is_put,
        table_id: d8.table_id,
        hash: d8_hash,
        new_lines: d8.new_lines,
        status: entry_status,
        batch: d8.is_multi ? '{multi: 1'b1, last: d8.last, index: d8.slot, group: group} : '0,
        geom: d8.is_multi ? d8.geom : '0
    };
    entry.key_rec = d8.key_rec;
    entry.reply = d8.reply;
  end

  // Queue the condition with the entry, and load it with the request, in builds with PUT only
  logic [QUEUE_W-1:0] push_word;
  logic [QUEUE_W-1:0] head_word;

  if (PUT_EN) begin : g_queue_cond
    cond_t head_cond;

    assign push_word = {entry, d8.cond};
    assign {head, head_cond} = head_word;

    always_ff @(posedge clk) begin
      admit.cond <= head_cond;
    end
  end else begin : g_queue_plain
    logic unused_cond;
    assign unused_cond = ^d8.cond;
    assign push_word = entry;
    assign head = head_word;
    assign admit.cond = '0;
  end

  ukv_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(QUEUE_W)
  ) u_admit_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (d8_valid),
      .push_data (push_word),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_word),
      .count     (queue_count)
  );

  // Wait until every line counted at the last beat has been written. The counts are queued
  // apart in plain registers, so that the pop does not wait on the wide queue head.
  if (PUT_EN) begin : g_wait_lines
    localparam int unsigned PTR_W = $clog2(DEPTH);

    logic [SEQ_W-1:0] seq_mem   [DEPTH];
    logic [PTR_W-1:0] seq_wr_ptr;
    logic [PTR_W-1:0] seq_rd_ptr;
    logic [SEQ_W-1:0] seq_gap;

    always_ff @(posedge clk) begin
      if (d8_valid) begin
        seq_mem[seq_wr_ptr] <= d8.seq;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seq_wr_ptr <= '0;
        seq_rd_ptr <= '0;
      end else begin
        seq_wr_ptr <= seq_wr_ptr + PTR_W'(d8_valid);
        seq_rd_ptr <= seq_rd_ptr + PTR_W'(pop);
      end
    end

    assign seq_gap    = done_seq - seq_mem[seq_rd_ptr];
    assign head_ready = !seq_gap[SEQ_W-1];
  end else begin : g_no_lines
    logic unused_seq;
    assign unused_seq = ^{done_seq, d8.seq};
    assign head_ready = 1'b1;
  end

  assign pop = head_valid && head_ready;

  // Load the request in every cycle, it is read only with admit_valid. An enable would put
  // the pop and its fan-out ahead of the queue fetch.
  always_ff @(posedge clk) begin
    admit.admit   <= head.admit;
    admit.key_rec <= head.key_rec;
    admit.reply   <= head.reply;
  end

  // Bound the claimed contexts by the queue depth. A claim is taken off the credits a cycle
  // late, with the registered first beat, and counted against the room in that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= CREDIT_W'(DEPTH);
    end else begin
      credits <= credits - CREDIT_W'(claimed) + CREDIT_W'(pop);
    end
  end

  // Reset the valid from rst_n itself, which holds it low from the cycle after rst_n falls
  // without a gate on its wide fan-out in the context unit
  always_ff @(posedge clk) begin
    if (!port_rst_n) begin
      admit_valid_q <= 1'b0;
    end else begin
      admit_valid_q <= pop;
    end
  end

  assign admit.admit_valid = admit_valid_q;

  assign room = (credits != CREDIT_W'(claimed));

endmodule
