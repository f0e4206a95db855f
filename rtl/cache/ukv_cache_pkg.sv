// Hot-object cache local definitions

package ukv_cache_pkg;
  import ukv_pkg::*;

  // Entry fields kept in the register file
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]    line_addr;
    logic [OBJ_LINES_W-1:0]    slot_lines;
    logic [CACHE_LINE_IDX_W:0] copy_lines;
    logic [STAMP_W-1:0]        stamp;
  } entry_meta_t;

  // Data RAM read of one copy line. meta rides along for the validator message.
  typedef struct packed {
    logic [CTX_W-1:0]            ctx;
    logic [CACHE_LINE_IDX_W-1:0] line;
    logic                        first;
    logic                        last;
    entry_meta_t                 meta;
  } copy_read_t;

endpackage
