// Read request splitter and issue

module ukv_rd_issue
  import ukv_pkg::*;
#(
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    port_rst_n,
    input logic [TABLES-1:0][15:0] table_req_id,
    input logic [TABLES-1:0]       table_ido,

    // Tables whose reads are refused
    input logic [TABLES-1:0] table_bound,

    // Command queue head
    input  logic    head_valid,
    input  rd_cmd_t head_cmd,
    output logic    head_pop,

    // Free tag slot
    input logic                   pick_valid,
    input logic [READ_SLOT_W-1:0] pick_slot,
    input logic [            1:0] pick_gen_bits,

    // Tag allocation
    output logic                   alloc_valid,
    output logic [READ_SLOT_W-1:0] alloc_slot,
    output logic [      CTX_W-1:0] alloc_ctx,
    output logic [    TABLE_W-1:0] alloc_table,
    output logic                   alloc_first,
    output logic [ LINE_IDX_W-1:0] alloc_end_line,
    output logic [ LINE_IDX_W-1:0] alloc_start_line,
    output logic                   alloc_to_buffer,
    output logic                   alloc_dword,
    output logic [     ADDR_W-1:0] alloc_addr,

    // Command state
    output logic                       accept_valid,
    output logic      [     CTX_W-1:0] accept_ctx,
    output logic                       accept_refused,
    output rd_kind_e                   accept_kind,
    output val_meta_t                  accept_meta,
    output logic      [           1:0] accept_requests,
    output logic      [LINE_IDX_W-1:0] accept_next_line,

    // Follow-up requests
    input  logic                  follow_pick_valid,
    input  logic [     CTX_W-1:0] follow_pick_ctx,
    output logic                  follow_take,
    output logic [     CTX_W-1:0] follow_lookup_ctx,
    input  logic [LINE_IDX_W-1:0] follow_next_line,
    output logic                  follow_issued,
    output logic [     CTX_W-1:0] follow_issued_ctx,
    output logic                  follow_refused,
    output logic [     CTX_W-1:0] follow_refused_ctx,

    // Requests to the transmit queue
    ukv_txreq_if.src txreq
);

  localparam int unsigned LINE_NUM_W = ADDR_W - LINE_SHIFT;
  localparam int unsigned HIGH_W = LINE_NUM_W - LINE_IDX_W;
  localparam int unsigned HIGH_LOW_W = HIGH_W / 2;
  localparam int unsigned HIGH_UP_W = HIGH_W - HIGH_LOW_W;
  localparam int unsigned BASE_W = LINE_NUM_W + HIGH_W + OBJ_LINES_W + TABLE_W;
  localparam logic [9:0] LINE_DW = 10'd16;

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [TABLE_W-1:0]    table_id;
    logic [ADDR_W-1:0]     addr;
    logic [9:0]            len_dw;
    logic                  first;
    logic [LINE_IDX_W-1:0] start_line;
    logic [LINE_IDX_W-1:0] end_line;
    logic                  to_buffer;
    logic [15:0]           req_id;
    logic                  ido;
  } request_t;

  typedef struct packed {
    logic [LINE_NUM_W-1:0]  line_num;
    logic [HIGH_W-1:0]      high_next;
    logic [OBJ_LINES_W-1:0] lines;
    logic [TABLE_W-1:0]     table_id;
  } base_t;

  // New command stage
  logic                        new_valid;
  request_t                    new_req;
  rd_kind_e                    new_kind;
  val_meta_t                   new_meta;
  logic      [            1:0] new_requests;
  logic      [ LINE_IDX_W-1:0] new_next_line;
  base_t                       new_base;
  logic      [ HIGH_LOW_W-1:0] new_next_low;
  logic                        new_next_carry;
  base_t                       base_wdata;
  logic                        new_issue;
  logic                        new_bound;
  logic                        new_refuse;
  logic                        new_leave;
  logic      [OBJ_LINES_W-1:0] head_lines;
  logic      [            2:0] head_room;
  logic      [OBJ_LINES_W-1:0] head_first_lines;
  logic      [OBJ_LINES_W-1:0] head_rest;

  // Follow-up stages
  logic                        stage1_valid;
  logic      [      CTX_W-1:0] stage1_ctx;
  logic                        stage1_advance;
  logic                        base_read;
  logic      [      CTX_W-1:0] base_read_ctx;
  logic      [     BASE_W-1:0] base_rdata;
  base_t                       stage1_base;
  logic      [OBJ_LINES_W-1:0] stage1_left;
  logic      [OBJ_LINES_W-1:0] stage1_lines;
  logic      [   LINE_IDX_W:0] follow_low;
  logic      [     HIGH_W-1:0] follow_high;
  logic                        follow_valid;
  request_t                    follow_req;
  logic                        follow_issue;
  logic                        follow_bound;
  logic                        follow_refuse;
  logic                        follow_leave;
  logic                        issue_room;

  // Output queue
  logic      [            1:0] out_count;
  tlp_hdr_t                    out_hdr          [2];
  logic                        out_pop;
  logic                        out_keep;
  logic                        issue;
  request_t                    issue_req;
  tlp_hdr_t                    issue_hdr;
  logic      [           15:0] head_req_id;
  logic                        head_ido;
  logic      [           15:0] stage1_req_id;
  logic                        stage1_ido;

  // Size the first request of a command
  always_comb begin
    head_lines = head_cmd.lines;
    if (head_lines == '0) begin
      head_lines = OBJ_LINES_W'(1);
    end else if (head_lines > OBJ_LINES_W'(OBJ_MAX_LINES)) begin
      head_lines = OBJ_LINES_W'(OBJ_MAX_LINES);
    end
    head_room = 3'd4 - 3'(head_cmd.addr[7:6]);
    head_first_lines = (head_lines < OBJ_LINES_W'(head_room)) ? head_lines : OBJ_LINES_W'(head_room);
    head_rest = head_lines - head_first_lines;
  end

  assign head_pop = head_valid && (!new_valid || new_leave);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_valid <= 1'b0;
    end else if (head_pop) begin
      new_valid <= 1'b1;
    end else if (new_leave) begin
      new_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      new_req.ctx <= head_cmd.ctx;
      new_req.table_id <= head_cmd.table_id;
      new_req.addr <= head_cmd.addr;
      new_req.first <= 1'b1;
      new_req.start_line <= '0;
      new_req.req_id <= head_req_id;
      new_req.ido <= head_ido;
      new_kind <= head_cmd.kind;
      new_meta <= head_cmd.meta;
      new_base <= '{
          line_num: head_cmd.addr[ADDR_W-1:LINE_SHIFT],
          high_next: '0,
          lines: head_lines,
          table_id: head_cmd.table_id
      };
      new_next_low <= head_cmd.addr[LINE_SHIFT+LINE_IDX_W+:HIGH_LOW_W] + 1'b1;
      new_next_carry <= &head_cmd.addr[LINE_SHIFT+LINE_IDX_W+:HIGH_LOW_W];
      case (head_cmd.kind)
        RD_OBJECT: begin
          new_req.len_dw    <= 10'(head_first_lines) * LINE_DW;
          new_req.end_line  <= LINE_IDX_W'(head_first_lines);
          new_req.to_buffer <= 1'b1;
          new_requests      <= 2'd1 + 2'((head_rest + OBJ_LINES_W'(3)) >> 2);
          new_next_line     <= LINE_IDX_W'(head_first_lines);
        end
        RD_VERSION: begin
          new_req.len_dw    <= 10'd1;
          new_req.end_line  <= LINE_IDX_W'(1);
          new_req.to_buffer <= 1'b0;
          new_requests      <= 2'd1;
          new_next_line     <= '0;
        end
        default: begin
          new_req.len_dw    <= LINE_DW;
          new_req.end_line  <= LINE_IDX_W'(1);
          new_req.to_buffer <= 1'b0;
          new_requests      <= 2'd1;
          new_next_line     <= '0;
        end
      endcase
    end
  end

  // Keep each command's address for its follow-ups, with the upper line bits plus one. The lower
  // half of the sum is formed as the command enters the stage and the upper half as it issues,
  // because a carry through all 55 bits takes most of a cycle.
  always_comb begin
    base_wdata = new_base;
    base_wdata.high_next = {
      new_base.line_num[LINE_NUM_W-1-:HIGH_UP_W] + HIGH_UP_W'(new_next_carry), new_next_low
    };
  end

  ukv_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH(BASE_W)
  ) u_base (
      .clk  (clk),
      .we   (new_issue),
      .waddr(new_req.ctx),
      .wdata(base_wdata),
      .re   (base_read),
      .raddr(base_read_ctx),
      .rdata(base_rdata)
  );

  // Take an armed follow-up, and read again while stage 1 waits
  assign stage1_advance = stage1_valid && (!follow_valid || follow_leave);
  assign follow_take = follow_pick_valid && (!stage1_valid || stage1_advance);
  assign base_read = follow_take || (stage1_valid && !stage1_advance);
  assign base_read_ctx = follow_take ? follow_pick_ctx : stage1_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else if (follow_take) begin
      stage1_valid <= 1'b1;
    end else if (stage1_advance) begin
      stage1_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (follow_take) begin
      stage1_ctx <= follow_pick_ctx;
    end
  end

  // Size the follow-up from the next line
  assign follow_lookup_ctx = stage1_ctx;
  assign stage1_base = base_t'(base_rdata);
  assign stage1_left = stage1_base.lines - OBJ_LINES_W'(follow_next_line);
  assign stage1_lines = (stage1_left > OBJ_LINES_W'(4)) ? OBJ_LINES_W'(4) : stage1_left;

  // Add the next line to the base. The upper line bits plus one are kept with the base, so that
  // the carry out of the low bits only selects them.
  assign follow_low = {1'b0, stage1_base.line_num[LINE_IDX_W-1:0]} + {1'b0, follow_next_line};
  assign follow_high = follow_low[LINE_IDX_W] ? stage1_base.high_next :
      stage1_base.line_num[LINE_NUM_W-1:LINE_IDX_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_valid <= 1'b0;
    end else if (stage1_advance) begin
      follow_valid <= 1'b1;
    end else if (follow_leave) begin
      follow_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_advance) begin
      follow_req.ctx <= stage1_ctx;
      follow_req.table_id <= stage1_base.table_id;
      follow_req.addr <= {follow_high, follow_low[LINE_IDX_W-1:0], LINE_SHIFT'(0)};
      follow_req.len_dw <= 10'(stage1_lines) * LINE_DW;
      follow_req.first <= 1'b0;
      follow_req.start_line <= follow_next_line;
      follow_req.end_line <= follow_next_line + LINE_IDX_W'(stage1_lines);
      follow_req.to_buffer <= 1'b1;
      follow_req.req_id <= stage1_req_id;
      follow_req.ido <= stage1_ido;
    end
  end

  // Pick the requester ID and IDO of a request's table as it enters its stage, so that only
  // the stage select lies between the registers and the header offered in the issue cycle. Pick
  // the bound of each waiting request's table.
  if (TABLES > 1) begin : g_tables
    assign head_req_id   = table_req_id[head_cmd.table_id];
    assign head_ido      = table_ido[head_cmd.table_id];
    assign stage1_req_id = table_req_id[stage1_base.table_id];
    assign stage1_ido    = table_ido[stage1_base.table_id];
    assign new_bound     = table_bound[new_req.table_id];
    assign follow_bound  = table_bound[follow_req.table_id];
    assign alloc_table   = issue_req.table_id;
  end else begin : g_one_table
    // The table number is always 0 in this build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_table;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_table = ^{head_cmd.table_id, stage1_base.table_id, issue_req.table_id,
                            new_req.table_id, follow_req.table_id};

    assign head_req_id = table_req_id[0];
    assign head_ido = table_ido[0];
    assign stage1_req_id = table_req_id[0];
    assign stage1_ido = table_ido[0];
    assign new_bound = table_bound[0];
    assign follow_bound = table_bound[0];
    assign alloc_table = '0;
  end

  // Refuse a request of a table at its bound without a tag. A refused command leaves at once,
  // so that it never holds up the commands behind it, and waits only in a cycle when a
  // follow-up is refused, because the two share the counter.
  assign follow_refuse = follow_valid && follow_bound;
  assign new_refuse = new_valid && new_bound && !follow_refuse;

  // Issue one request per cycle, follow-ups first
  assign issue_room = (out_count != 2'd2) && pick_valid;
  assign issue = issue_room && (follow_valid ? !follow_bound : (new_valid && !new_bound));
  assign follow_issue = issue && follow_valid;
  assign new_issue = issue && !follow_valid;

  // Form each stage's departure from the registers again rather than from the issue decision,
  // which drives every tag slot, because the departures take the next follow-up and pop the
  // command queue
  assign follow_leave = follow_valid && (follow_bound || issue_room);
  assign new_leave = new_valid && (new_bound ? !follow_refuse : (!follow_valid && issue_room));
  assign issue_req = follow_valid ? follow_req : new_req;

  always_comb begin
    issue_hdr            = '0;
    issue_hdr.ttype      = TLP_MRD;
    issue_hdr.addr       = issue_req.addr;
    issue_hdr.len_dw     = issue_req.len_dw;
    issue_hdr.first_be   = 4'hF;
    issue_hdr.last_be    = (issue_req.len_dw == 10'd1) ? 4'h0 : 4'hF;
    issue_hdr.tag        = {pick_gen_bits, pick_slot};
    issue_hdr.req_id     = issue_req.req_id;
    issue_hdr.ido        = issue_req.ido;
    issue_hdr.cpl_status = CPL_SC;
  end

  assign alloc_valid        = issue;
  assign alloc_slot         = pick_slot;
  assign alloc_ctx          = issue_req.ctx;
  assign alloc_first        = issue_req.first;
  assign alloc_end_line     = issue_req.end_line;
  assign alloc_start_line   = issue_req.start_line;
  assign alloc_to_buffer    = issue_req.to_buffer;
  assign alloc_dword        = (issue_req.len_dw == 10'd1);
  assign alloc_addr         = issue_req.addr;

  assign accept_valid       = new_leave;
  assign accept_ctx         = new_req.ctx;
  assign accept_refused     = new_refuse;
  assign accept_kind        = new_kind;
  assign accept_meta        = new_meta;
  assign accept_requests    = new_requests;
  assign accept_next_line   = new_next_line;

  assign follow_issued      = follow_issue;
  assign follow_issued_ctx  = follow_req.ctx;
  assign follow_refused     = follow_refuse;
  assign follow_refused_ctx = follow_req.ctx;

  // Hold requests for the transmit queue. A request issued while none is held is
  // offered in its issue cycle and kept only if it is not taken.
  assign out_pop            = txreq.valid && txreq.ready;
  assign out_keep           = issue && !((out_count == 2'd0) && out_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count <= '0;
    end else begin
      out_count <= out_count + 2'(issue) - 2'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop) begin
      out_hdr[0] <= out_hdr[1];
    end
    if (out_keep) begin
      if ((out_count - 2'(out_pop)) == 2'd0) begin
        out_hdr[0] <= issue_hdr;
      end else begin
        out_hdr[1] <= issue_hdr;
      end
    end
  end

  assign txreq.valid = port_rst_n && ((out_count != 2'd0) || issue);
  assign txreq.sop   = 1'b1;
  assign txreq.eop   = 1'b1;
  assign txreq.hdr   = (out_count != 2'd0) ? out_hdr[0] : issue_hdr;
  assign txreq.data  = '0;
  assign txreq.be    = '0;

endmodule
