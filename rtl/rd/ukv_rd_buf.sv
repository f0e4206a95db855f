// Request data buffer and bank arbiter

module ukv_rd_buf
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,

    // Completion writes, never held, with their bank decoded a cycle ahead
    input logic                  cpl_valid,
    input logic [           3:0] cpl_banks,
    input logic [     CTX_W-1:0] cpl_ctx,
    input logic [LINE_IDX_W-1:0] cpl_line,
    input logic [    DATA_W-1:0] cpl_data,

    // Staging writes, cache copy writes and reads
    ukv_bufwr_if.dst stage,
    ukv_bufwr_if.dst copy_wr,
    ukv_bufrd_if.dst value_rd,
    ukv_bufrd_if.dst image_rd
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANK_DEPTH = NUM_CTX * REGION_LINES / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned READERS = 2;

  logic                   running;

  // Held requests
  logic                   stage_held;
  logic [      CTX_W-1:0] stage_ctx;
  logic [ LINE_IDX_W-1:0] stage_line;
  logic [     DATA_W-1:0] stage_data;
  logic                   stage_grant;
  logic                   copy_valid;
  logic                   copy_grant;
  logic [      BANKS-1:0] copy_select;
  logic                   copy_first;
  logic [    READERS-1:0] read_held;
  logic [      CTX_W-1:0] read_ctx       [READERS];
  logic [ LINE_IDX_W-1:0] read_line      [READERS];
  logic [    READERS-1:0] read_grant;
  logic                   read_priority;

  // Bank ports
  logic [      BANKS-1:0] bank_en;
  logic [      BANKS-1:0] bank_we;
  logic [BANK_ADDR_W-1:0] bank_addr      [  BANKS];
  logic [     DATA_W-1:0] bank_wdata     [  BANKS];
  logic [     DATA_W-1:0] bank_rdata     [  BANKS];

  // Read returns
  logic [    READERS-1:0] return_pending;
  logic [     BANK_W-1:0] return_bank    [READERS];
  logic [    READERS-1:0] rsp_valid;
  logic [     DATA_W-1:0] rsp_data       [READERS];

  // Accept nothing during reset and in the first cycle after it
  always_ff @(posedge clk) begin
    if (!port_rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Arbitrate per bank: completion, staging and copy in turn, then the two readers in turn
  always_comb begin
    logic [BANKS-1:0] bank_busy;
    logic [BANK_W-1:0] reader_bank[READERS];
    logic [BANK_W-1:0] copy_bank;
    logic first_reader;
    logic reader;

    bank_en     = '0;
    bank_we     = '0;
    bank_busy   = '0;
    stage_grant = 1'b0;
    copy_grant  = 1'b0;
    read_grant  = '0;
    copy_bank   = copy_wr.line[BANK_W-1:0];

    // Select write data by the completion's bank decoded a cycle ahead, then between staging
    // and copy by the copy's own bank. The grants decode the bank again from the completion's
    // line, so that they do not wait for the buffer tree of the 512-bit data select.
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_addr[bank] = '0;
      bank_wdata[bank] = cpl_banks[bank] ? cpl_data : copy_select[bank] ? copy_wr.data : stage_data;
    end

    if (cpl_valid) begin
      bank_busy[cpl_line[BANK_W-1:0]] = 1'b1;
      bank_en[cpl_line[BANK_W-1:0]]   = 1'b1;
      bank_we[cpl_line[BANK_W-1:0]]   = 1'b1;
      bank_addr[cpl_line[BANK_W-1:0]] = {cpl_ctx, cpl_line[LINE_IDX_W-1]};
    end

    if (copy_first && copy_valid && !bank_busy[copy_bank]) begin
      copy_grant           = 1'b1;
      bank_busy[copy_bank] = 1'b1;
      bank_en[copy_bank]   = 1'b1;
      bank_we[copy_bank]   = 1'b1;
      bank_addr[copy_bank] = {copy_wr.ctx, copy_wr.line[LINE_IDX_W-1]};
    end

    if (stage_held && !bank_busy[stage_line[BANK_W-1:0]]) begin
      stage_grant                       = 1'b1;
      bank_busy[stage_line[BANK_W-1:0]] = 1'b1;
      bank_en[stage_line[BANK_W-1:0]]   = 1'b1;
      bank_we[stage_line[BANK_W-1:0]]   = 1'b1;
      bank_addr[stage_line[BANK_W-1:0]] = {stage_ctx, stage_line[LINE_IDX_W-1]};
    end

    if (!copy_first && copy_valid && !bank_busy[copy_bank]) begin
      copy_grant           = 1'b1;
      bank_busy[copy_bank] = 1'b1;
      bank_en[copy_bank]   = 1'b1;
      bank_we[copy_bank]   = 1'b1;
      bank_addr[copy_bank] = {copy_wr.ctx, copy_wr.line[LINE_IDX_W-1]};
    end

    first_reader = read_priority;
    for (int turn = 0; turn < READERS; turn++) begin
      reader = (turn == 0) ? first_reader : !first_reader;
      reader_bank[reader] = read_line[reader][BANK_W-1:0];
      if (read_held[reader] && !bank_busy[reader_bank[reader]]) begin
        read_grant[reader]             = 1'b1;
        bank_busy[reader_bank[reader]] = 1'b1;
        bank_en[reader_bank[reader]]   = 1'b1;
        bank_addr[reader_bank[reader]] = {read_ctx[reader], read_line[reader][LINE_IDX_W-1]};
      end
    end
  end

  // Four line-interleaved banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    ukv_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DATA_W)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // Hold one staging write
  if (PUT_EN) begin : g_stage
    assign stage.ready = port_rst_n && running && (!stage_held || stage_grant);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_held <= 1'b0;
      end else if (stage.valid && stage.ready) begin
        stage_held <= 1'b1;
      end else if (stage_grant) begin
        stage_held <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (stage.valid && stage.ready) begin
        stage_ctx  <= stage.ctx;
        stage_line <= stage.line;
        stage_data <= stage.data;
      end
    end
  end else begin : g_no_stage
    assign stage.ready = 1'b0;
    assign stage_held  = 1'b0;
    assign stage_ctx   = '0;
    assign stage_line  = '0;
    assign stage_data  = '0;
  end

  // Write a copy line straight into its bank, so ready means the line is in the buffer
  assign copy_valid = port_rst_n && running && copy_wr.valid;
  assign copy_wr.ready = copy_grant;

  // Pick the copy's data on its bank unless staging wins that bank. This uses no completion
  // term, because a completion's bank selects its own data ahead of this one.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      copy_select[bank] = copy_valid && (copy_wr.line[BANK_W-1:0] == BANK_W'(bank)) &&
          (copy_first || !stage_held || (stage_line[BANK_W-1:0] != BANK_W'(bank)));
    end
  end

  // Alternate staging and copy when both want one bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_first <= 1'b0;
    end else if (stage_held && copy_valid &&
                 (stage_line[BANK_W-1:0] == copy_wr.line[BANK_W-1:0]) &&
                 (stage_grant || copy_grant)) begin
      copy_first <= !copy_first;
    end
  end

  // Hold one read per port
  assign value_rd.req_ready = port_rst_n && running && (!read_held[0] || read_grant[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_held[0] <= 1'b0;
    end else if (value_rd.req_valid && value_rd.req_ready) begin
      read_held[0] <= 1'b1;
    end else if (read_grant[0]) begin
      read_held[0] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (value_rd.req_valid && value_rd.req_ready) begin
      read_ctx[0]  <= value_rd.req_ctx;
      read_line[0] <= value_rd.req_line;
    end
  end

  if (PUT_EN) begin : g_image
    assign image_rd.req_ready = port_rst_n && running && (!read_held[1] || read_grant[1]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_held[1] <= 1'b0;
      end else if (image_rd.req_valid && image_rd.req_ready) begin
        read_held[1] <= 1'b1;
      end else if (read_grant[1]) begin
        read_held[1] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (image_rd.req_valid && image_rd.req_ready) begin
        read_ctx[1]  <= image_rd.req_ctx;
        read_line[1] <= image_rd.req_line;
      end
    end
  end else begin : g_no_image
    assign image_rd.req_ready = 1'b0;
    assign read_held[1]       = 1'b0;
    assign read_ctx[1]        = '0;
    assign read_line[1]       = '0;
  end

  // Alternate the readers when both want one bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_priority <= 1'b0;
    end else if (read_held[0] && read_held[1] &&
                 (read_line[0][BANK_W-1:0] == read_line[1][BANK_W-1:0]) && (read_grant != '0)) begin
      read_priority <= !read_priority;
    end
  end

  // Return read data two cycles after the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_pending <= '0;
      rsp_valid      <= '0;
    end else begin
      return_pending <= read_grant;
      rsp_valid      <= return_pending;
    end
  end

  always_ff @(posedge clk) begin
    for (int reader = 0; reader < READERS; reader++) begin
      if (read_grant[reader]) begin
        return_bank[reader] <= read_line[reader][BANK_W-1:0];
      end
      if (return_pending[reader]) begin
        rsp_data[reader] <= bank_rdata[return_bank[reader]];
      end
    end
  end

  assign value_rd.rsp_valid = rsp_valid[0];
  assign value_rd.rsp_data  = rsp_data[0];

  if (PUT_EN) begin : g_image_rsp
    assign image_rd.rsp_valid = rsp_valid[1];
    assign image_rd.rsp_data  = rsp_data[1];
  end else begin : g_no_image_rsp
    // The image reader's grant and return are constant in this build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_image;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_image = ^{stage_grant, rsp_valid[1], rsp_data[1]};

    assign image_rd.rsp_valid = 1'b0;
    assign image_rd.rsp_data = '0;
  end

endmodule
