// Validator local definitions

package ukv_val_pkg;
  import ukv_pkg::*;

  // Results of a line message kept until the done of its command
  // A conditional first-line read keeps the version it will report in v1, which is the
  // expected version when the first version is odd. A copy from the cache also keeps the
  // object's line address and slot size and the fill stamp for its version re-read.
  typedef struct packed {
    logic [VERSION_W-1:0]   v1;
    logic [VERSION_W-1:0]   v2;
    logic [STAMP_W-1:0]     stamp;
    logic [VALUE_LEN_W-1:0] value_len;
    logic                   key_match;
    logic                   sane;
    logic                   live;
    logic                   fits;
    logic                   mismatch;
    logic                   cached;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [OBJ_LINES_W-1:0] lines;
    logic [STAMP_W-1:0]     fill_stamp;
  } line_res_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [OBJ_LINES_W-1:0] lines;
  } cand_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    rd_kind_e         kind;
    val_meta_t        meta;
    rd_status_e       status;
  } msg_ctl_t;

  // Object fields of a copy message
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]    line_addr;
    logic [OBJ_LINES_W-1:0]    slot_lines;
    logic [CACHE_LINE_IDX_W:0] copy_lines;
    logic [STAMP_W-1:0]        stamp;
  } copy_obj_t;

  // Step of the decision stage
  typedef enum logic [1:0] {
    ACT_NONE,
    ACT_NEXT,
    ACT_FAIL
  } action_e;

endpackage
