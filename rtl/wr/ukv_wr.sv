// Write engine

module ukv_wr
  import ukv_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          ukv_cfg_if.unit  cfg,
          ukv_wrcmd_if.wr  wrcmd,
          ukv_msi_if.dst   msi,
          ukv_bufrd_if.src image_rd,
          ukv_txreq_if.src txreq
);

  localparam int unsigned CMD_W = $bits(wr_cmd_t);
  localparam int unsigned CMD_DEPTH = NUM_LOCK_SLOTS;
  localparam int unsigned BUF_DEPTH = REGION_LINES;
  localparam int unsigned BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int unsigned LINE_CNT_W = $clog2(OBJ_MAX_LINES) + 1;
  localparam int unsigned BLOCK_LINES = 4;
  localparam int unsigned DW_PER_LINE = LINE_BYTES / 4;
  localparam logic [BE_W-1:0] FIRST_LINE_BE = {{(BE_W - 4) {1'b1}}, 4'h0};
  localparam logic [BE_W-1:0] DW_BE = BE_W'(4'hF);

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_IMAGE,
    PH_RELEASE
  } phase_e;

  // Command queue, one entry per lock slot
  logic                       cmdq_valid;
  logic [          CMD_W-1:0] cmdq_data;
  logic                       cmdq_pop;
  logic [$clog2(CMD_DEPTH):0] cmdq_count;

  ukv_fifo #(
      .DEPTH(CMD_DEPTH),
      .WIDTH(CMD_W)
  ) u_cmdq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (wrcmd.cmd_valid),
      .push_data (wrcmd.cmd),
      .pop       (cmdq_pop),
      .head_valid(cmdq_valid),
      .head_data (cmdq_data),
      .count     (cmdq_count)
  );

  // Image lines read ahead of the TLP builder
  logic               linebuf_valid;
  logic [ DATA_W-1:0] linebuf_data;
  logic               linebuf_pop;
  logic [BUF_PTR_W:0] linebuf_count;

  ukv_fifo #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_linebuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (image_rd.rsp_valid),
      .push_data (image_rd.rsp_data),
      .pop       (linebuf_pop),
      .head_valid(linebuf_valid),
      .head_data (linebuf_data),
      .count     (linebuf_count)
  );

  // Current command
  phase_e                      phase;
  // The image size is taken from the queue head into cur_lines
  /* verilator lint_off UNUSEDSIGNAL */
  wr_cmd_t                     cur;
  /* verilator lint_on UNUSEDSIGNAL */
  wr_cmd_t                     cmdq_cmd;
  logic       [LINE_CNT_W-1:0] cur_lines;
  logic       [LINE_CNT_W-1:0] cmdq_lines;
  logic       [LINE_CNT_W-1:0] rd_line;
  logic       [LINE_CNT_W-1:0] reserved;
  logic       [LINE_CNT_W-1:0] tx_line;
  logic       [LINE_CNT_W-1:0] chunk_left;
  // Writes need only the requester ID and the IDO enable of the table
  /* verilator lint_off UNUSEDSIGNAL */
  table_cfg_t                  cur_table;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmdq_cmd = cmdq_data;
  assign cmdq_lines = !cmdq_cmd.with_image ? '0 :
      (cmdq_cmd.lines > OBJ_LINES_W'(OBJ_MAX_LINES)) ? LINE_CNT_W'(OBJ_MAX_LINES) :
      LINE_CNT_W'(cmdq_cmd.lines);
  assign cur_table = cfg.cfg.tables[cur.table_id];

  // Read requests, limited to the room in the line buffer
  logic rd_accept;

  assign image_rd.req_valid = rst_n && (phase == PH_IMAGE) && (rd_line < cur_lines) &&
      (reserved < LINE_CNT_W'(BUF_DEPTH));
  assign image_rd.req_ctx = cur.ctx;
  assign image_rd.req_line = rd_line[LINE_IDX_W-1:0];
  assign rd_accept = image_rd.req_valid && image_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + LINE_CNT_W'(rd_accept) - LINE_CNT_W'(linebuf_pop);
    end
  end

  // TLP output register
  logic                  tx_valid_q;
  logic                  tx_sop_q;
  logic                  tx_eop_q;
  tlp_hdr_t              tx_hdr_q;
  logic     [DATA_W-1:0] tx_data_q;
  logic     [  BE_W-1:0] tx_be_q;
  logic                  tx_release_q;
  logic     [ CTX_W-1:0] tx_ctx_q;
  logic                  tx_free;
  logic                  tx_accept;

  assign tx_free   = !tx_valid_q || txreq.ready;
  assign tx_accept = tx_valid_q && txreq.ready;

  // Next beat
  logic                       load;
  logic                       next_sop;
  logic                       next_eop;
  tlp_hdr_t                   next_hdr;
  logic     [     DATA_W-1:0] next_data;
  logic     [       BE_W-1:0] next_be;
  logic                       next_release;
  logic                       msi_take;
  logic                       cmd_take;
  logic     [LINE_ADDR_W-1:0] chunk_line_addr;
  logic     [ LINE_CNT_W-1:0] chunk_lines;
  logic     [ LINE_CNT_W-1:0] lines_left;
  logic     [ LINE_CNT_W-1:0] block_left;
  logic     [ LINE_CNT_W-1:0] chunk_left_next;
  logic     [            3:0] msi_lane;

  assign msi_take = (phase == PH_IDLE) && msi.valid && tx_free;
  assign cmd_take = (phase == PH_IDLE) && !msi.valid && cmdq_valid;
  assign cmdq_pop = cmd_take;
  assign msi.ready = rst_n && (phase == PH_IDLE) && tx_free;
  assign msi_lane = msi.addr[5:2];

  // Split the image at 256-byte boundaries
  assign lines_left = cur_lines - tx_line;
  assign block_left = LINE_CNT_W'(BLOCK_LINES) - LINE_CNT_W'(chunk_line_addr[1:0]);
  assign chunk_lines = (lines_left < block_left) ? lines_left : block_left;
  assign chunk_left_next = (chunk_left == '0) ? chunk_lines - 1'b1 : chunk_left - 1'b1;
  assign linebuf_pop = (phase == PH_IMAGE) && tx_free && linebuf_valid;

  always_comb begin
    load                = 1'b0;
    next_sop            = 1'b1;
    next_eop            = 1'b1;
    next_hdr            = '0;
    next_data           = '0;
    next_be             = DW_BE;
    next_release        = 1'b0;

    next_hdr.ttype      = TLP_MWR;
    next_hdr.len_dw     = 10'd1;
    next_hdr.first_be   = 4'hF;
    next_hdr.last_be    = 4'h0;
    next_hdr.cpl_status = CPL_SC;

    case (phase)
      PH_IDLE: begin
        // Interrupt write to the MSI address, data in its own lanes
        load = msi_take;
        next_hdr.addr = {msi.addr[ADDR_W-1:2], 2'b00};
        next_hdr.req_id = cfg.cfg.completer_id;
        next_data = DATA_W'(msi.data) << (32 * msi_lane);
        next_be = DW_BE << (4 * msi_lane);
      end

      PH_IMAGE: begin
        // Object bytes 4 onward, RO set so that only the release stays ordered
        load = linebuf_pop;
        next_sop = chunk_left == '0;
        next_eop = chunk_left_next == '0;
        next_hdr.addr = ADDR_W'({chunk_line_addr, LINE_SHIFT'(0)}) |
            ((tx_line == '0) ? ADDR_W'(OBJ_KEY_LEN_OFFSET) : '0);
        next_hdr.len_dw = 10'(chunk_lines * DW_PER_LINE) - ((tx_line == '0) ? 10'd1 : 10'd0);
        next_hdr.last_be = 4'hF;
        next_hdr.req_id = cur_table.req_id;
        next_hdr.ido = cur_table.ido_enable;
        next_hdr.ro = 1'b1;
        next_data = linebuf_data;
        next_be = (tx_line == '0) ? FIRST_LINE_BE : '1;
      end

      default: begin
        // Release write of v+2 at the version word
        load = tx_free;
        next_release = 1'b1;
        next_hdr.addr = ADDR_W'({cur.line_addr, LINE_SHIFT'(0)});
        next_hdr.req_id = cur_table.req_id;
        next_hdr.ido = cur_table.ido_enable;
        next_data = DATA_W'(cur.release_version);
      end
    endcase
  end

  // Sequence the command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase           <= PH_IDLE;
      chunk_line_addr <= '0;
      rd_line         <= '0;
      tx_line         <= '0;
      chunk_left      <= '0;
      cur_lines       <= '0;
    end else begin
      if (rd_accept) begin
        rd_line <= rd_line + 1'b1;
      end

      case (phase)
        PH_IDLE: begin
          if (cmd_take) begin
            chunk_line_addr <= cmdq_cmd.line_addr;
            cur_lines       <= cmdq_lines;
            rd_line         <= '0;
            tx_line         <= '0;
            chunk_left      <= '0;
            phase           <= (cmdq_lines == '0) ? PH_RELEASE : PH_IMAGE;
          end
        end

        PH_IMAGE: begin
          if (linebuf_pop) begin
            chunk_line_addr <= chunk_line_addr + 1'b1;
            tx_line <= tx_line + 1'b1;
            chunk_left <= chunk_left_next;
            if (tx_line + 1'b1 == cur_lines) begin
              phase <= PH_RELEASE;
            end
          end
        end

        default: begin
          if (tx_free) begin
            phase <= PH_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cur <= cmdq_cmd;
    end
  end

  // Hold the beat until the transmit queue takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid_q   <= 1'b0;
      tx_release_q <= 1'b0;
    end else if (load) begin
      tx_valid_q   <= 1'b1;
      tx_release_q <= next_release;
    end else if (tx_accept) begin
      tx_valid_q   <= 1'b0;
      tx_release_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      tx_sop_q  <= next_sop;
      tx_eop_q  <= next_eop;
      tx_hdr_q  <= next_hdr;
      tx_data_q <= next_data;
      tx_be_q   <= next_be;
      tx_ctx_q  <= cur.ctx;
    end
  end

  assign txreq.valid = rst_n && tx_valid_q;
  assign txreq.sop   = tx_sop_q;
  assign txreq.eop   = tx_eop_q;
  assign txreq.hdr   = tx_hdr_q;
  assign txreq.data  = tx_data_q;
  assign txreq.be    = tx_be_q;

  // Report the release once it is in the transmit queue
  logic             done_valid_q;
  logic [CTX_W-1:0] done_ctx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= tx_accept && tx_release_q;
    end
  end

  always_ff @(posedge clk) begin
    done_ctx_q <= tx_ctx_q;
  end

  assign wrcmd.done_valid = rst_n && done_valid_q;
  assign wrcmd.done_ctx   = done_ctx_q;

endmodule
