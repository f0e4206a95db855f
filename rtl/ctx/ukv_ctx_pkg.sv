// Context table local definitions

package ukv_ctx_pkg;
  import ukv_pkg::*;

  // Request phase of one context
  typedef enum logic [4:0] {
    PH_IDLE     = 5'd0,
    PH_WAIT     = 5'd1,
    PH_BUCKET   = 5'd2,
    PH_OBJECT   = 5'd3,
    PH_VERSION  = 5'd4,
    PH_BACKOFF  = 5'd5,
    PH_LINE0    = 5'd6,
    PH_ACQUIRE  = 5'd7,
    PH_CHECK    = 5'd8,
    PH_RELEASE  = 5'd9,
    PH_RESTART  = 5'd10,
    PH_RESPOND  = 5'd11,
    PH_ERR_WAIT = 5'd12,
    PH_RETRY    = 5'd13,
    PH_HOLD     = 5'd14,
    PH_SHARE    = 5'd15,
    PH_COPY     = 5'd16,
    PH_CACHED   = 5'd17
  } phase_e;

  // Event sources into the pipeline
  typedef enum logic [2:0] {
    SRC_ADMIT   = 3'd0,
    SRC_VERDICT = 3'd1,
    SRC_LOCK    = 3'd2,
    SRC_DONE    = 3'd3,
    SRC_EXPIRY  = 3'd4,
    SRC_WAKE    = 3'd5,
    SRC_SHARE   = 3'd6
  } source_e;

  // Backoff wheel geometry
  localparam int unsigned DELAY_W = 24;
  localparam int unsigned WHEEL_SLOT_W = 8;
  localparam int unsigned WHEEL_SLOTS = 1 << WHEEL_SLOT_W;
  localparam int unsigned ROUNDS_W = DELAY_W - WHEEL_SLOT_W;
  localparam int unsigned SHIFT_MAX = 6;
  localparam int unsigned SPAN_W = 16 + SHIFT_MAX;

  // Largest value a fill may carry, which ends within the last cached line
  localparam int unsigned FILL_VALUE_MAX = CACHE_LINES * LINE_BYTES - OBJ_VALUE_OFFSET;

  // Jitter generator, a right-shifting Galois LFSR stepped once per backoff
  localparam int unsigned LFSR_W = 32;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 32'h8020_0003;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 32'h1D87_2B41;

  // Fields written once at admission, kept in a RAM read in S0. is_put is set
  // for a PUT and a DELETE, which both write the object under its lock.
  typedef struct packed {
    logic                   is_put;
    logic                   is_delete;
    logic                   conditional;
    logic [TABLE_W-1:0]     table_id;
    logic [HASH_W-1:0]      hash;
    logic [OBJ_LINES_W-1:0] new_lines;
    status_e                status;
    batch_t                 batch;
  } ctx_info_t;

  // Control state, reset. err_count counts the error restarts of the request,
  // err_seen marks an ERROR answer that a failed read decided, candidate
  // marks a recorded candidate, expired marks a final release that the
  // lifetime limit decided and charge marks a bucket read that follows an
  // LE_CHANGED. lead marks a batch key that leads its group until the verdict on its first
  // bucket read, and parked a leader whose bucket read or free waits for its followers.
  typedef struct packed {
    phase_e                  phase;
    logic                    writer;
    logic                    owner;
    logic                    lock_path;
    logic                    held;
    logic                    fresh;
    status_e                 final_status;
    logic [ERR_BUDGET_W-1:0] err_count;
    logic                    err_seen;
    logic                    candidate;
    logic                    expired;
    logic                    charge;
    logic                    lead;
    logic                    parked;
  } ctx_ctrl_t;

  localparam ctx_ctrl_t CTRL_IDLE = '{
      phase: PH_IDLE,
      writer: 1'b0,
      owner: 1'b0,
      lock_path: 1'b0,
      held: 1'b0,
      fresh: 1'b0,
      final_status: ST_OK,
      err_count: '0,
      err_seen: 1'b0,
      candidate: 1'b0,
      expired: 1'b0,
      charge: 1'b0,
      lead: 1'b0,
      parked: 1'b0
  };

  // Candidate and result fields, kept in a RAM read in S0
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [OBJ_LINES_W-1:0] lines;
    logic [VERSION_W-1:0]   version;
    logic [VALUE_LEN_W-1:0] value_len;
  } ctx_data_t;

  // Conflict entry flags, kept in flops
  typedef struct packed {
    logic owned;
    logic handoff;
    logic chain;
  } entry_flags_t;

  // Conflict entry fields, kept in a register file
  typedef struct packed {
    logic [CTX_W-1:0]  owner;
    logic [HASH_W-1:0] owner_hash;
    logic [CTX_W-1:0]  head;
    logic [CTX_W-1:0]  tail;
  } entry_fields_t;

  localparam int unsigned ENTRY_FIELDS_W = $bits(entry_fields_t);

  typedef struct packed {
    entry_flags_t  flags;
    entry_fields_t fields;
  } entry_t;

  // Object and version that the final release of an entry's last owner wrote,
  // passed from waiter to waiter along the chain, kept in a RAM per context.
  // deleted marks the release of a DELETE.
  typedef struct packed {
    logic                   valid;
    logic                   deleted;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [VERSION_W-1:0]   version;
  } release_rec_t;

  // Follower bookkeeping that a decision hands to ukv_ctx_share. follow names the leader of a
  // new follower, first carries the verdict on a leader's first bucket read, and taken marks a
  // follower's decision on the replayed line.
  typedef struct packed {
    logic             follow;
    logic [CTX_W-1:0] leader;
    logic             lead;
    logic             hold;
    logic             start;
    logic             first;
    logic             good;
    logic             taken;
    logic             park;
  } share_update_t;

  // Everything stage S3 writes and emits
  typedef struct packed {
    ctx_ctrl_t          ctrl;
    ctx_data_t          data;
    logic               entry_we;
    entry_t             entry;
    logic               link_we;
    logic [CTX_W-1:0]   link_ctx;
    logic [CTX_W-1:0]   link_next;
    logic               wake;
    logic [CTX_W-1:0]   wake_ctx;
    release_rec_t       release_rec;
    logic               append;
    logic               free;
    logic               backoff;
    logic [DELAY_W-1:0] delay;
    logic               rd_valid;
    rd_cmd_t            rd;
    logic               lock_valid;
    lock_cmd_t          lock;
    logic               resp_valid;
    resp_t              resp;
    logic               locked_path;
    logic               lifetime;
    share_update_t      share;
    logic               copy_valid;
    copy_cmd_t          copy;
    logic               cache_hit;
    logic               cache_stale;
  } update_t;

endpackage
