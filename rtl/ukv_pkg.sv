// Updraft-KVS shared definitions

// Constants are shared by every unit, so each unit uses only some of them.
/* verilator lint_off UNUSEDPARAM */
package ukv_pkg;

  // Stream geometry
  localparam int unsigned DATA_W = 512;
  localparam int unsigned BE_W = DATA_W / 8;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_SHIFT = 6;

  // Contexts, read tags and lock slots
  localparam int unsigned NUM_CTX = 128;
  localparam int unsigned CTX_W = 7;
  localparam int unsigned NUM_READ_SLOTS = 256;
  localparam int unsigned READ_SLOT_W = 8;
  localparam int unsigned TAG_W = 10;
  localparam int unsigned NUM_LOCK_SLOTS = 16;
  localparam int unsigned LOCK_SLOT_W = 4;
  localparam int unsigned LOCK_GEN_W = 4;

  // Tag bits 9 and 8: PCIe reserves 2'b00 when 10-bit tags are enabled
  localparam logic [1:0] TAG_READ_GEN0 = 2'b01;
  localparam logic [1:0] TAG_READ_GEN1 = 2'b10;
  localparam logic [1:0] TAG_LOCK = 2'b11;

  // Tables
  localparam int unsigned NUM_TABLES = 8;
  localparam int unsigned TABLE_W = 3;
  localparam int unsigned GEOM_W = 5;
  localparam int unsigned GEOM_MAX = 24;

  // Host memory layout
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned LINE_ADDR_W = 44;
  localparam int unsigned REGION_LINES = 8;
  localparam int unsigned LINE_IDX_W = 3;
  localparam int unsigned OBJ_LINES_W = 4;
  localparam int unsigned OBJ_MAX_LINES = 8;
  localparam int unsigned KEY_BYTES = 32;
  localparam int unsigned KEY_W = 8 * KEY_BYTES;
  localparam int unsigned KEY_LEN_W = 6;
  localparam int unsigned KEY_REC_W = KEY_W + 8;
  localparam int unsigned VALUE_MAX_BYTES = 472;
  localparam int unsigned VALUE_LEN_W = 9;
  localparam int unsigned OBJ_VERSION_OFFSET = 0;
  localparam int unsigned OBJ_KEY_LEN_OFFSET = 4;
  localparam int unsigned OBJ_FLAGS_OFFSET = 5;
  localparam int unsigned OBJ_VALUE_LEN_OFFSET = 6;
  localparam int unsigned OBJ_KEY_OFFSET = 8;
  localparam int unsigned OBJ_VALUE_OFFSET = 40;
  localparam int unsigned OBJ_FLAG_LIVE = 0;
  localparam int unsigned OBJ_FLAG_DELETED = 1;
  localparam int unsigned VERSION_W = 32;
  localparam int unsigned HASH_W = 32;
  localparam int unsigned SIG_W = 16;
  localparam int unsigned SLOTS_PER_BUCKET = 8;
  localparam int unsigned SLOT_IDX_W = 3;
  localparam int unsigned CONFLICT_W = 8;
  localparam int unsigned NUM_CONFLICT = 256;
  localparam int unsigned ATTEMPT_W = 3;
  localparam int unsigned ERR_BUDGET_W = 3;
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned QUARANTINE_W = 8;

  // Hot-object cache
  localparam int unsigned CACHE_ENTRIES = 128;
  localparam int unsigned CACHE_IDX_W = 7;
  localparam int unsigned CACHE_LINES = 4;
  localparam int unsigned CACHE_LINE_IDX_W = 2;
  localparam int unsigned FLUSH_GEN_W = 16;

  // Bucket slot, one little-endian 64-bit word
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [OBJ_LINES_W-1:0] lines;
    logic [SIG_W-1:0]       sig;
  } slot_t;

  // Frame layout
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned IP_HDR_BYTES = 20;
  localparam int unsigned UDP_HDR_BYTES = 8;
  localparam int unsigned KV_HDR_BYTES = 16;
  localparam int unsigned FRAME_KV_OFFSET = ETH_HDR_BYTES + IP_HDR_BYTES + UDP_HDR_BYTES;
  localparam int unsigned FRAME_KEY_OFFSET = FRAME_KV_OFFSET + KV_HDR_BYTES;
  localparam int unsigned FRAME_VALUE_OFFSET = FRAME_KEY_OFFSET + KEY_BYTES;
  localparam int unsigned RESP_VALUE_OFFSET = FRAME_KV_OFFSET + KV_HDR_BYTES;
  localparam logic [15:0] KV_MAGIC = 16'h554B;
  localparam logic [7:0] OP_GET = 8'h01;
  localparam logic [7:0] OP_PUT = 8'h02;
  localparam logic [7:0] OP_DELETE = 8'h03;
  localparam logic [7:0] OP_MULTI_GET = 8'h04;
  localparam logic [7:0] OP_RESPONSE = 8'h80;
  localparam logic [7:0] RESP_IP_TTL = 8'd64;
  localparam int unsigned REQ_FLAG_IF_VERSION = 0;

  // Multi-GET batches
  localparam int unsigned BATCH_MAX = 8;
  localparam int unsigned BATCH_IDX_W = 3;
  localparam int unsigned BATCH_CNT_W = 4;
  localparam int unsigned BATCH_KEY_STRIDE = KEY_BYTES;

  // Response status
  typedef enum logic [2:0] {
    ST_OK          = 3'd0,
    ST_NOT_FOUND   = 3'd1,
    ST_BUSY        = 3'd2,
    ST_ERROR       = 3'd3,
    ST_TOO_LARGE   = 3'd4,
    ST_UNSUPPORTED = 3'd5,
    ST_BAD_TABLE   = 3'd6,
    ST_MISMATCH    = 3'd7
  } status_e;

  // Reply fields kept per context
  typedef struct packed {
    logic [47:0] mac;
    logic [31:0] ip;
    logic [15:0] port;
    logic [31:0] request_id;
    logic [7:0] opcode;
    logic [7:0] table_id;
    logic [BATCH_IDX_W-1:0] index;
  } reply_t;

  localparam int unsigned REPLY_W = $bits(reply_t);

  // PCIe transaction layer
  typedef enum logic [2:0] {
    TLP_MRD  = 3'd0,
    TLP_MWR  = 3'd1,
    TLP_CAS  = 3'd2,
    TLP_CPL  = 3'd3,
    TLP_CPLD = 3'd4
  } tlp_type_e;

  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } cpl_status_e;

  typedef struct packed {
    tlp_type_e   ttype;
    logic [63:0] addr;
    logic [9:0]  len_dw;
    logic [3:0]  first_be;
    logic [3:0]  last_be;
    logic [9:0]  tag;
    logic [15:0] req_id;
    logic [15:0] cpl_id;
    logic        ro;
    logic        ido;
    cpl_status_e cpl_status;
    logic [11:0] byte_count;
    logic [6:0]  lower_addr;
  } tlp_hdr_t;

  localparam int unsigned TLP_HDR_W = $bits(tlp_hdr_t);

  // Flow-control credits, one data credit is 16 bytes
  localparam int unsigned CRED_H_W = 8;
  localparam int unsigned CRED_D_W = 12;
  localparam int unsigned DATA_CREDIT_BYTES = 16;
  localparam int unsigned RXQ_POSTED_ENTRIES = 8;
  localparam int unsigned RXQ_NONPOSTED_ENTRIES = 8;
  localparam int unsigned RXQ_POSTED_DATA_CREDITS = 8;

  // Transmit queue partition
  localparam int unsigned TXQ_ENTRIES = 32;
  localparam int unsigned TXQ_POSTED = 16;
  localparam int unsigned TXQ_NONPOSTED = 12;
  localparam int unsigned TXQ_COMPLETION = 4;
  localparam int unsigned TXQ_SLOT_BYTES = 256;

  // Ordering table
  typedef enum logic [1:0] {
    CLASS_P   = 2'd0,
    CLASS_NP  = 2'd1,
    CLASS_CPL = 2'd2
  } tlp_class_e;

  // ORD_RELAXED waits unless the later TLP has RO, or IDO and another ID
  typedef enum logic [1:0] {
    ORD_PASS    = 2'd0,
    ORD_WAIT    = 2'd1,
    ORD_RELAXED = 2'd2
  } ord_rule_e;

  // Rows are the later TLP, columns the earlier one
  localparam ord_rule_e ORDER_TABLE[3][3] = '{
      '{ORD_RELAXED, ORD_PASS, ORD_PASS},
      '{ORD_WAIT, ORD_WAIT, ORD_PASS},
      '{ORD_RELAXED, ORD_PASS, ORD_WAIT}
  };

  // Cells the requirements leave free, with the choice above
  localparam logic ORDER_FREE[3][3] = '{
      '{1'b0, 1'b0, 1'b0},
      '{1'b0, 1'b1, 1'b1},
      '{1'b0, 1'b1, 1'b1}
  };

  function automatic tlp_class_e tlp_class(input tlp_type_e ttype);
    case (ttype)
      TLP_MWR: return CLASS_P;
      TLP_MRD, TLP_CAS: return CLASS_NP;
      default: return CLASS_CPL;
    endcase
  endfunction

  // Ordering ID: requester ID of a request, completer ID of a completion
  function automatic logic ord_must_wait(
      input tlp_class_e later_class, input logic later_ro, input logic later_ido,
      input logic [15:0] later_id, input tlp_class_e earlier_class, input logic [15:0] earlier_id);
    case (ORDER_TABLE[later_class][earlier_class])
      ORD_PASS: return 1'b0;
      ORD_WAIT: return 1'b1;
      default:  return !(later_ro || (later_ido && (later_id != earlier_id)));
    endcase
  endfunction

  // Read engine commands
  typedef enum logic [1:0] {
    RD_BUCKET  = 2'd0,
    RD_OBJECT  = 2'd1,
    RD_VERSION = 2'd2,
    RD_LINE0   = 2'd3
  } rd_kind_e;

  // charge: the bucket read follows a conditional CAS that found another even
  // version, and the validator adds that failed attempt to its count
  // cached: the version re-read of a cached attempt, decided against the copy
  typedef struct packed {
    logic                   fresh;
    logic                   locked;
    logic                   is_put;
    logic                   charge;
    logic                   cached;
    logic [OBJ_LINES_W-1:0] new_lines;
    logic [SIG_W-1:0]       sig;
  } val_meta_t;

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    rd_kind_e               kind;
    logic [TABLE_W-1:0]     table_id;
    logic [ADDR_W-1:0]      addr;
    logic [OBJ_LINES_W-1:0] lines;
    val_meta_t              meta;
  } rd_cmd_t;

  // RS_REFUSED: not sent, the table's quarantined slots are at QUARANTINE_MAX
  typedef enum logic [2:0] {
    RS_OK        = 3'd0,
    RS_CPL_ERROR = 3'd1,
    RS_TIMEOUT   = 3'd2,
    RS_MALFORMED = 3'd3,
    RS_REFUSED   = 3'd4
  } rd_status_e;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    rd_kind_e          kind;
    val_meta_t         meta;
    logic              line_valid;
    logic              done;
    rd_status_e        status;
    logic [DATA_W-1:0] data;
  } rd_val_t;

  // Validator verdicts
  typedef enum logic [3:0] {
    VD_CANDIDATE  = 4'd0,
    VD_NOT_FOUND  = 4'd1,
    VD_OBJECT_OK  = 4'd2,
    VD_HIT        = 4'd3,
    VD_RETRY      = 4'd4,
    VD_FALLBACK   = 4'd5,
    VD_CHECK_OK   = 4'd6,
    VD_CHECK_FAIL = 4'd7,
    VD_TOO_LARGE  = 4'd8,
    VD_ERROR      = 4'd9,
    VD_BUSY       = 4'd10,
    VD_MISMATCH   = 4'd11,
    VD_STALE      = 4'd12,
    VD_STALE_ERR  = 4'd13
  } verdict_e;

  // slot: bucket slot that links the object, on VD_CHECK_OK of a DELETE's
  // bucket read under the lock. clean: a VD_HIT of an optimistic object read
  // whose two versions were equal and even with no lock record excusing them.
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    verdict_e               verdict;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [OBJ_LINES_W-1:0] lines;
    logic [VERSION_W-1:0]   version;
    logic [VALUE_LEN_W-1:0] value_len;
    logic [ATTEMPT_W-1:0]   attempt;
    logic [SLOT_IDX_W-1:0]  slot;
    logic                   clean;
  } verdict_t;

  // Lock unit commands and events
  // LK_RETRY asks to read again under the held lock while the lease runs
  typedef enum logic [2:0] {
    LK_ACQUIRE = 3'd0,
    LK_RELEASE = 3'd1,
    LK_RESTART = 3'd2,
    LK_FINISH  = 3'd3,
    LK_RETRY   = 3'd4
  } lock_op_e;

  // is_put is set for a PUT and a DELETE, which change data and leave no
  // read-only record. conditional fixes the CAS compare value at version.
  // delete_writes asks LK_RELEASE for the slot clear and flags write of a
  // DELETE, at bucket_line and slot, ahead of the release.
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    lock_op_e               op;
    logic                   is_put;
    logic                   conditional;
    logic                   delete_writes;
    logic [TABLE_W-1:0]     table_id;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [OBJ_LINES_W-1:0] lines;
    logic [VERSION_W-1:0]   version;
    logic [STAMP_W-1:0]     deadline;
    logic [LINE_ADDR_W-1:0] bucket_line;
    logic [SLOT_IDX_W-1:0]  slot;
  } lock_cmd_t;

  // LE_EXPIRED: lifetime limit reached, any held lock already released.
  // LE_CHANGED: a conditional CAS found another even version, the slot stays
  // owned without the lock
  typedef enum logic [2:0] {
    LE_GRANTED  = 3'd0,
    LE_RELEASED = 3'd1,
    LE_BUSY     = 3'd2,
    LE_ERROR    = 3'd3,
    LE_EXPIRED  = 3'd4,
    LE_CHANGED  = 3'd5
  } lock_evt_e;

  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    lock_evt_e            evt;
    logic [VERSION_W-1:0] version;
  } lock_evt_t;

  // Read-only lock record that excuses versions v, v+1 and v+2
  typedef struct packed {
    logic                   valid;
    logic                   released;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [VERSION_W-1:0]   version;
    logic [STAMP_W-1:0]     release_stamp;
  } lock_rec_t;

  // Object of a lock held by a context, as the slot took it at acquire
  typedef struct packed {
    logic                   valid;
    logic [CTX_W-1:0]       ctx;
    logic [LINE_ADDR_W-1:0] line_addr;
  } lock_hold_t;

  // Write engine commands
  // with_delete: the slot clear at bucket_line and slot and the flags write
  // of a DELETE go ahead of the release, as an image would
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic                   with_image;
    logic                   with_delete;
    logic [TABLE_W-1:0]     table_id;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [OBJ_LINES_W-1:0] lines;
    logic [VERSION_W-1:0]   release_version;
    logic [STAMP_W-1:0]     deadline;
    logic [LINE_ADDR_W-1:0] bucket_line;
    logic [SLOT_IDX_W-1:0]  slot;
  } wr_cmd_t;

  // Kind and condition of a PUT or DELETE, kept beside the key record
  typedef struct packed {
    logic                 is_delete;
    logic                 conditional;
    logic [VERSION_W-1:0] expected;
  } cond_t;

  localparam int unsigned COND_W = $bits(cond_t);

  // Place of an admitted key in its batch. group is the index of the batch's
  // first key with the same bucket under the batch's descriptor snapshot.
  typedef struct packed {
    logic                   multi;
    logic                   last;
    logic [BATCH_IDX_W-1:0] index;
    logic [BATCH_IDX_W-1:0] group;
  } batch_t;

  // Admission. geom is the GEOMETRY of a batch key's descriptor snapshot, zero
  // for every other request. It is the top field, so that the other fields keep
  // the bit positions that the top-level testbench decodes.
  typedef struct packed {
    logic [GEOM_W-1:0]      geom;
    logic [CTX_W-1:0]       ctx;
    logic                   drop;
    logic                   is_put;
    logic [TABLE_W-1:0]     table_id;
    logic [HASH_W-1:0]      hash;
    logic [OBJ_LINES_W-1:0] new_lines;
    status_e                status;
    batch_t                 batch;
  } admit_t;

  // Fill request of a clean answer, passed with its lines to the cache.
  // stamp and flush_gen are those of the GET's admission.
  typedef struct packed {
    logic                   valid;
    logic [TABLE_W-1:0]     table_id;
    logic [HASH_W-1:0]      hash;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [OBJ_LINES_W-1:0] slot_lines;
    logic [STAMP_W-1:0]     stamp;
    logic [FLUSH_GEN_W-1:0] flush_gen;
  } fill_t;

  // Responses
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    status_e                status;
    logic [VALUE_LEN_W-1:0] value_len;
    logic [VERSION_W-1:0]   version;
    fill_t                  fill;
  } resp_t;

  // Cache copy request of a hinted GET, queued one per context
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [TABLE_W-1:0] table_id;
    logic [HASH_W-1:0]  hash;
  } copy_cmd_t;

  // Outcome of a copy for the validator. copied clear: the re-check failed
  // and nothing was written. stamp: admission stamp of the filling GET.
  typedef struct packed {
    logic [CTX_W-1:0]          ctx;
    logic                      copied;
    logic [LINE_ADDR_W-1:0]    line_addr;
    logic [OBJ_LINES_W-1:0]    slot_lines;
    logic [CACHE_LINE_IDX_W:0] copy_lines;
    logic [STAMP_W-1:0]        stamp;
    logic [DATA_W-1:0]         data;
  } copy_val_t;

  // Configuration
  typedef struct packed {
    logic [ADDR_W-1:0]      base;
    logic [GEOM_W-1:0]      geom;
    logic [15:0]            req_id;
    logic                   enable;
    logic                   put_enable;
    logic                   ido_enable;
    logic                   delete_enable;
    logic                   cache_enable;
    logic [FLUSH_GEN_W-1:0] flush_gen;
  } table_cfg_t;

  typedef struct packed {
    table_cfg_t [NUM_TABLES-1:0] tables;
    logic [47:0]                 mac;
    logic [31:0]                 ip;
    logic [15:0]                 udp_port;
    logic                        engine_enable;
    logic [31:0]                 cpl_timeout;
    logic [31:0]                 lease;
    logic [15:0]                 backoff_base;
    logic [3:0]                  backoff_max;
    logic [ATTEMPT_W-1:0]        retry_budget;
    logic [ERR_BUDGET_W-1:0]     error_budget;
    logic [31:0]                 lifetime;
    logic [QUARANTINE_W-1:0]     quarantine_max;
    logic [15:0]                 completer_id;
    logic [NUM_TABLES-1:0]       cache_flush;
  } cfg_t;

  // Statistics counters
  typedef enum int unsigned {
    STAT_RX_FRAMES        = 0,
    STAT_DROP_RUNT        = 1,
    STAT_DROP_MAC_ERROR   = 2,
    STAT_DROP_ETHERTYPE   = 3,
    STAT_DROP_IP_HEADER   = 4,
    STAT_DROP_FRAGMENT    = 5,
    STAT_DROP_DST_MAC     = 6,
    STAT_DROP_DST_IP      = 7,
    STAT_DROP_PROTOCOL    = 8,
    STAT_DROP_UDP_PORT    = 9,
    STAT_DROP_IP_CSUM     = 10,
    STAT_DROP_UDP_CSUM    = 11,
    STAT_DROP_LENGTH      = 12,
    STAT_DROP_MAGIC       = 13,
    STAT_DROP_KEY_LEN     = 14,
    STAT_GET_REQUESTS     = 15,
    STAT_PUT_REQUESTS     = 16,
    STAT_RESP_OK          = 17,
    STAT_RESP_NOT_FOUND   = 18,
    STAT_RESP_BUSY        = 19,
    STAT_RESP_ERROR       = 20,
    STAT_RESP_TOO_LARGE   = 21,
    STAT_RESP_UNSUPP      = 22,
    STAT_RESP_BAD_TABLE   = 23,
    STAT_ATTEMPT_FAIL     = 24,
    STAT_KEY_MISMATCH     = 25,
    STAT_LOCKED_PATH      = 26,
    STAT_CAS_ISSUED       = 27,
    STAT_CAS_FAILED       = 28,
    STAT_LEASE_EXPIRED    = 29,
    STAT_CPL_TIMEOUT      = 30,
    STAT_CPL_ERROR        = 31,
    STAT_CPL_STALE        = 32,
    STAT_TX_FRAMES        = 33,
    STAT_MMIO_UNSUPP      = 34,
    STAT_CONFLICT_WAIT    = 35,
    STAT_CPL_MALFORMED    = 36,
    STAT_ERR_RECOVERED    = 37,
    STAT_ERR_FAILED       = 38,
    STAT_LIFETIME_EXPIRED = 39,
    STAT_READ_REFUSED     = 40,
    STAT_DELETE_REQUESTS  = 41,
    STAT_RESP_MISMATCH    = 42,
    STAT_MGET_FRAMES      = 43,
    STAT_MGET_KEYS        = 44,
    STAT_BUCKET_SHARED    = 45,
    STAT_CACHE_HITS       = 46,
    STAT_CACHE_STALE      = 47,
    STAT_CACHE_FILLS      = 48,
    STAT_CACHE_FILL_DROPS = 49
  } stat_e;

  localparam int unsigned NUM_STATS = 50;
  localparam int unsigned STAT_W = 48;

  // Error log
  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_CPL_STATUS    = 4'd1,
    ERR_CPL_TIMEOUT   = 4'd2,
    ERR_CAS_TIMEOUT   = 4'd3,
    ERR_CAS_STATUS    = 4'd4,
    ERR_MMIO          = 4'd5,
    ERR_CPL_MALFORMED = 4'd6,
    ERR_LIFETIME      = 4'd7
  } err_code_e;

  typedef struct packed {
    err_code_e   code;
    logic [63:0] addr;
    logic [31:0] info;
  } err_t;

  // Register map, byte offsets in BAR 0
  localparam int unsigned BAR_OFFSET_W = 16;
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_BUILD = 16'h0008;
  localparam logic [15:0] REG_CACHE_CAP = 16'h000C;
  localparam logic [15:0] REG_MAC_LO = 16'h0010;
  localparam logic [15:0] REG_MAC_HI = 16'h0014;
  localparam logic [15:0] REG_IP_ADDR = 16'h0018;
  localparam logic [15:0] REG_UDP_PORT = 16'h001C;
  localparam logic [15:0] REG_CPL_TIMEOUT = 16'h0020;
  localparam logic [15:0] REG_LEASE = 16'h0024;
  localparam logic [15:0] REG_BACKOFF_BASE = 16'h0028;
  localparam logic [15:0] REG_BACKOFF_MAX = 16'h002C;
  localparam logic [15:0] REG_RETRY_BUDGET = 16'h0030;
  localparam logic [15:0] REG_ERROR_BUDGET = 16'h0034;
  localparam logic [15:0] REG_LIFETIME = 16'h0038;
  localparam logic [15:0] REG_QUARANTINE_MAX = 16'h003C;
  localparam logic [15:0] REG_MSI_ADDR_LO = 16'h0040;
  localparam logic [15:0] REG_MSI_ADDR_HI = 16'h0044;
  localparam logic [15:0] REG_MSI_DATA = 16'h0048;
  localparam logic [15:0] REG_MSI_CTRL = 16'h004C;
  localparam logic [15:0] REG_ERR_STATUS = 16'h0050;
  localparam logic [15:0] REG_ERR_CODE = 16'h0054;
  localparam logic [15:0] REG_ERR_ADDR_LO = 16'h0058;
  localparam logic [15:0] REG_ERR_ADDR_HI = 16'h005C;
  localparam logic [15:0] REG_ERR_INFO = 16'h0060;
  localparam logic [15:0] REG_ERR_COUNT = 16'h0064;
  localparam logic [15:0] REG_TABLE_BASE = 16'h0100;
  localparam logic [15:0] REG_TABLE_STRIDE = 16'h0020;
  localparam logic [15:0] REG_TBL_BASE_LO = 16'h0000;
  localparam logic [15:0] REG_TBL_BASE_HI = 16'h0004;
  localparam logic [15:0] REG_TBL_GEOMETRY = 16'h0008;
  localparam logic [15:0] REG_TBL_REQ_ID = 16'h000C;
  localparam logic [15:0] REG_TBL_CTRL = 16'h0010;
  localparam logic [15:0] REG_TBL_INFLIGHT = 16'h0014;
  localparam logic [15:0] REG_STAT_BASE = 16'h0400;
  localparam logic [15:0] REG_STAT_STRIDE = 16'h0008;

  // Identity register fields
  localparam logic [15:0] ID_MAGIC = 16'h554B;
  localparam logic [7:0] RELEASE_MAJOR = 8'd1;
  localparam logic [7:0] RELEASE_MINOR = 8'd3;
  localparam logic [31:0] ID_VALUE = {ID_MAGIC, RELEASE_MAJOR, RELEASE_MINOR};

  // Register fields and reset values
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned BUILD_PUT = 0;
  localparam int unsigned BUILD_IDO = 1;
  localparam int unsigned BUILD_TABLES_LSB = 4;
  localparam int unsigned TBL_CTRL_ENABLE = 0;
  localparam int unsigned TBL_CTRL_PUT = 1;
  localparam int unsigned TBL_CTRL_IDO = 2;
  localparam int unsigned TBL_CTRL_DELETE = 3;
  localparam int unsigned TBL_CTRL_CACHE = 4;
  localparam int unsigned CACHE_CAP_ENTRIES_LSB = 0;
  localparam int unsigned CACHE_CAP_LINES_LSB = 16;
  localparam int unsigned MSI_CTRL_ENABLE = 0;
  localparam int unsigned ERR_STATUS_VALID = 0;
  localparam int unsigned ERR_STATUS_OVERFLOW = 1;
  localparam logic [31:0] CPL_TIMEOUT_RESET = 32'd262144;
  localparam logic [31:0] LEASE_RESET = 32'd16384;
  localparam logic [15:0] BACKOFF_BASE_RESET = 16'd32;
  localparam logic [3:0] BACKOFF_MAX_RESET = 4'd4;
  localparam logic [ATTEMPT_W-1:0] RETRY_BUDGET_RESET = 3'd4;
  localparam logic [ERR_BUDGET_W-1:0] ERROR_BUDGET_RESET = 3'd2;
  localparam logic [31:0] LIFETIME_RESET = 32'd7340032;
  localparam logic [QUARANTINE_W-1:0] QUARANTINE_MAX_RESET = 8'd32;
  localparam logic [15:0] UDP_PORT_RESET = 16'd7000;

endpackage
/* verilator lint_on UNUSEDPARAM */
