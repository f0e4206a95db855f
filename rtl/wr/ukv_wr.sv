// Write engine

module ukv_wr
  import ukv_pkg::*;
#(
    parameter bit          PUT_EN = 1'b1,
    parameter bit          IDO_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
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
  localparam int unsigned LINE_CNT_W = $clog2(OBJ_MAX_LINES) + 1;
  localparam logic [BE_W-1:0] DW_BE = BE_W'(4'hF);
  localparam logic [BE_W-1:0] SLOT_BE = BE_W'(8'hFF);
  localparam int unsigned FLAGS_DW_OFFSET = OBJ_FLAGS_OFFSET - OBJ_FLAGS_OFFSET % 4;
  localparam logic [3:0] FLAGS_FIRST_BE = 4'(1) << (OBJ_FLAGS_OFFSET % 4);
  localparam logic [7:0] FLAGS_DELETED = 8'(1) << OBJ_FLAG_DELETED;

  if (TABLES != 1 && TABLES != NUM_TABLES) begin : g_bad_tables
    $error("ukv_wr: TABLES must be 1 or %0d", NUM_TABLES);
  end

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_CHECK,
    PH_IMAGE,
    PH_CLEAR,
    PH_FLAGS,
    PH_RELEASE
  } phase_e;

  // Reset the unit from a registered copy of rst_n, so that the port drives only the gates that
  // hold the outputs low. The copy also holds msi.ready low in the first cycle after reset.
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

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
      .rst_n     (unit_rst_n),
      .push      (wrcmd.cmd_valid),
      .push_data (wrcmd.cmd),
      .pop       (cmdq_pop),
      .head_valid(cmdq_valid),
      .head_data (cmdq_data),
      .count     (cmdq_count)
  );

  // Current command
  // Only the context, table, line address, release version, deadline and bucket slot of cur are
  // read here.
  phase_e                   phase;
  /* verilator lint_off UNUSEDSIGNAL */
  wr_cmd_t                  cur;
  wr_cmd_t                  cmdq_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [LINE_CNT_W-1:0] cmdq_lines;
  logic                     cmdq_delete;
  logic                     cur_delete;
  logic                     cur_late;
  logic                     cur_skip;

  assign cmdq_cmd = cmdq_data;

  // Pick the requester ID and IDO of the command's table
  logic [15:0] cur_req_id;
  logic        cur_ido_table;
  logic        cur_ido;

  if (TABLES == 1) begin : g_one_table
    assign cur_req_id    = cfg.cfg.tables[0].req_id;
    assign cur_ido_table = cfg.cfg.tables[0].ido_enable;
  end else begin : g_tables
    assign cur_req_id    = cfg.cfg.tables[cur.table_id].req_id;
    assign cur_ido_table = cfg.cfg.tables[cur.table_id].ido_enable;
  end

  if (IDO_EN) begin : g_ido
    assign cur_ido = cur_ido_table;
  end else begin : g_no_ido
    logic unused_ido;
    assign unused_ido = cur_ido_table;
    assign cur_ido = 1'b0;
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
  logic                  tx_skip_q;
  logic                  tx_free;
  logic                  tx_accept;

  assign tx_free   = !tx_valid_q || txreq.ready;
  assign tx_accept = tx_valid_q && txreq.ready;

  // Value beats of the image
  logic              image_valid;
  logic              image_take;
  logic              image_sop;
  logic              image_eop;
  logic              image_last;
  logic [ADDR_W-1:0] image_addr;
  logic [       9:0] image_len_dw;
  logic [DATA_W-1:0] image_data;
  logic [  BE_W-1:0] image_be;
  logic              writes_start;
  logic              cmd_take;

  assign image_take   = image_valid && tx_free;
  assign writes_start = (phase == PH_CHECK) && !cur_late;

  if (PUT_EN) begin : g_image
    assign cmdq_lines = !cmdq_cmd.with_image ? '0 :
        (cmdq_cmd.lines > OBJ_LINES_W'(OBJ_MAX_LINES)) ? LINE_CNT_W'(OBJ_MAX_LINES) :
        LINE_CNT_W'(cmdq_cmd.lines);

    logic image_start;

    assign cmdq_delete = cmdq_cmd.with_delete;
    assign image_start = writes_start && !cur_delete;

    // Keep the image size and the DELETE flag, and compare the deadline with the stamp of this
    // cycle, which is one more than the registered one
    logic [LINE_CNT_W-1:0] cur_lines;
    logic [   STAMP_W-1:0] stamp_q;
    logic [   STAMP_W-1:0] behind;

    always_ff @(posedge clk) begin
      stamp_q <= wrcmd.stamp;
      if (cmd_take) begin
        cur_lines  <= cmdq_lines;
        cur_delete <= cmdq_delete;
      end
    end

    assign behind   = cur.deadline + ~stamp_q;
    assign cur_late = behind[STAMP_W-1];

    ukv_wr_image u_image (
        .clk            (clk),
        .rst_n          (unit_rst_n),
        .port_rst_n     (rst_n),
        .start          (image_start),
        .start_line_addr(cur.line_addr),
        .start_lines    (cur_lines),
        .ctx            (cur.ctx),
        .active         (phase == PH_IMAGE),
        .take           (tx_free),
        .beat_valid     (image_valid),
        .beat_sop       (image_sop),
        .beat_eop       (image_eop),
        .beat_last      (image_last),
        .beat_addr      (image_addr),
        .beat_len_dw    (image_len_dw),
        .beat_data      (image_data),
        .beat_be        (image_be),
        .image_rd       (image_rd)
    );
  end else begin : g_no_image
    // Commands carry no image in this build, so every one is a release alone
    logic unused_stamp;

    assign unused_stamp       = ^wrcmd.stamp;
    assign cur_late           = 1'b0;
    assign cmdq_lines         = '0;
    assign cmdq_delete        = 1'b0;
    assign cur_delete         = 1'b0;
    assign image_valid        = 1'b0;
    assign image_sop          = 1'b0;
    assign image_eop          = 1'b0;
    assign image_last         = 1'b0;
    assign image_addr         = '0;
    assign image_len_dw       = '0;
    assign image_data         = '0;
    assign image_be           = '0;
    assign image_rd.req_valid = 1'b0;
    assign image_rd.req_ctx   = '0;
    assign image_rd.req_line  = '0;
  end

  // Take the MSI request into a holding register, so that its ready and the command pick read
  // registers only
  logic              msi_held;
  logic [ADDR_W-1:2] msi_addr_q;
  logic [      31:0] msi_data_q;
  logic              msi_take;

  assign msi.ready = rst_n && unit_rst_n && !msi_held;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      msi_held <= 1'b0;
    end else if (msi.valid && msi.ready) begin
      msi_held <= 1'b1;
    end else if (msi_take) begin
      msi_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (msi.valid && msi.ready) begin
      msi_addr_q <= msi.addr[ADDR_W-1:2];
      msi_data_q <= msi.data;
    end
  end

  // Next beat
  logic                  load;
  logic                  next_sop;
  logic                  next_eop;
  tlp_hdr_t              next_hdr;
  logic     [DATA_W-1:0] next_data;
  logic     [  BE_W-1:0] next_be;
  logic                  next_release;
  logic     [       3:0] msi_lane;

  assign msi_take = (phase == PH_IDLE) && msi_held && tx_free;
  assign cmd_take = (phase == PH_IDLE) && !msi_held && cmdq_valid;
  assign cmdq_pop = cmd_take;
  assign msi_lane = msi_addr_q[5:2];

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
        next_hdr.addr = {msi_addr_q, 2'b00};
        next_hdr.req_id = cfg.cfg.completer_id;
        next_data = DATA_W'(msi_data_q) << (32 * msi_lane);
        next_be = DW_BE << (4 * msi_lane);
      end

      PH_CHECK: begin
        load = 1'b0;
      end

      PH_IMAGE: begin
        // RO is set so that only the release stays ordered
        load = image_take;
        next_sop = image_sop;
        next_eop = image_eop;
        next_hdr.addr = image_addr;
        next_hdr.len_dw = image_len_dw;
        next_hdr.last_be = 4'hF;
        next_hdr.req_id = cur_req_id;
        next_hdr.ido = cur_ido;
        next_hdr.ro = 1'b1;
        next_data = image_data;
        next_be = image_be;
      end

      PH_CLEAR: begin
        // Zero the bucket slot that links the object, 8 bytes in their own lanes
        load = tx_free;
        next_hdr.addr = ADDR_W'({cur.bucket_line, cur.slot, 3'b000});
        next_hdr.len_dw = 10'd2;
        next_hdr.last_be = 4'hF;
        next_hdr.req_id = cur_req_id;
        next_hdr.ido = cur_ido;
        next_hdr.ro = 1'b1;
        next_be = SLOT_BE << (8 * cur.slot);
      end

      PH_FLAGS: begin
        // Object flags byte alone, live clear and deleted set
        load = tx_free;
        next_hdr.addr = ADDR_W'({cur.line_addr, LINE_SHIFT'(FLAGS_DW_OFFSET)});
        next_hdr.first_be = FLAGS_FIRST_BE;
        next_hdr.req_id = cur_req_id;
        next_hdr.ido = cur_ido;
        next_hdr.ro = 1'b1;
        next_data = DATA_W'(FLAGS_DELETED) << (8 * OBJ_FLAGS_OFFSET);
        next_be = BE_W'(1) << OBJ_FLAGS_OFFSET;
      end

      default: begin
        // Release write of v+2 at the version word
        load = tx_free;
        next_release = 1'b1;
        next_hdr.addr = ADDR_W'({cur.line_addr, LINE_SHIFT'(0)});
        next_hdr.req_id = cur_req_id;
        next_hdr.ido = cur_ido;
        next_data = DATA_W'(cur.release_version);
      end
    endcase
  end

  // Sequence the command
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      phase <= PH_IDLE;
    end else begin
      case (phase)
        PH_IDLE: begin
          if (cmd_take) begin
            phase <= ((cmdq_lines == '0) && !cmdq_delete) ? PH_RELEASE : PH_CHECK;
          end
        end

        // Skip the image or the DELETE writes of a command past its deadline and send the
        // release alone
        PH_CHECK: begin
          if (cur_late) begin
            phase <= PH_RELEASE;
          end else begin
            phase <= cur_delete ? PH_CLEAR : PH_IMAGE;
          end
        end

        PH_IMAGE: begin
          if (image_take && image_last) begin
            phase <= PH_RELEASE;
          end
        end

        PH_CLEAR: begin
          if (tx_free) begin
            phase <= PH_FLAGS;
          end
        end

        PH_FLAGS: begin
          if (tx_free) begin
            phase <= PH_RELEASE;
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

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      cur_skip <= 1'b0;
    end else if (cmd_take) begin
      cur_skip <= 1'b0;
    end else if (phase == PH_CHECK) begin
      cur_skip <= cur_late;
    end
  end

  // Hold the beat until the transmit queue takes it
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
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
      tx_skip_q <= cur_skip;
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
  logic             done_skipped_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= tx_accept && tx_release_q;
    end
  end

  always_ff @(posedge clk) begin
    done_ctx_q     <= tx_ctx_q;
    done_skipped_q <= tx_skip_q;
  end

  assign wrcmd.done_valid   = rst_n && done_valid_q;
  assign wrcmd.done_ctx     = done_ctx_q;
  assign wrcmd.done_skipped = done_skipped_q;

endmodule
