// Register block

module ukv_csr
  import ukv_pkg::*;
#(
    parameter bit          PUT_EN = 1'b1,
    parameter bit          IDO_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] pcie_completer_id,

    ukv_mmio_if.dst  mmio,
    ukv_cfg_if.csr   cfg,
    ukv_msi_if.src   msi,
    ukv_event_if.csr rx_evt,
    ukv_event_if.csr ctx_evt,
    ukv_event_if.csr val_evt,
    ukv_event_if.csr lock_evt,
    ukv_event_if.csr rd_evt,
    ukv_event_if.csr rxq_evt,
    ukv_event_if.csr tx_evt,
    ukv_event_if.csr cache_evt
);

  localparam int unsigned SOURCES = 8;
  localparam int unsigned ERR_SOURCES = SOURCES + 1;
  localparam int unsigned ERR_SOURCE_CSR = SOURCES;
  localparam int unsigned STRIDE_SHIFT = $clog2(REG_TABLE_STRIDE);
  localparam int unsigned STAT_SHIFT = $clog2(REG_STAT_STRIDE);
  localparam int unsigned STAT_INDEX_W = $clog2(NUM_STATS);
  localparam logic [BAR_OFFSET_W:0] TABLE_END = (BAR_OFFSET_W + 1)'(REG_TABLE_BASE) +
      (BAR_OFFSET_W + 1)'(NUM_TABLES * REG_TABLE_STRIDE);
  localparam logic [BAR_OFFSET_W:0] STAT_END = (BAR_OFFSET_W + 1)'(REG_STAT_BASE) +
      (BAR_OFFSET_W + 1)'(NUM_STATS * REG_STAT_STRIDE);
  localparam logic [31:0] BUILD_VALUE = (TABLES << BUILD_TABLES_LSB) |
      (32'(IDO_EN) << BUILD_IDO) | (32'(PUT_EN) << BUILD_PUT);
  localparam logic [31:0] CACHE_CAP_VALUE = (32'(CACHE_ENTRIES) << CACHE_CAP_ENTRIES_LSB) |
      (32'(CACHE_LINES) << CACHE_CAP_LINES_LSB);

  // Check the map shape
  if ((REG_TABLE_STRIDE & (REG_TABLE_STRIDE - 1)) != 0 || (REG_STAT_STRIDE != 8)) begin : g_bad_map
    $error("ukv_csr: table stride must be a power of two and stat stride 8");
  end
  if (TABLES != 1 && TABLES != NUM_TABLES) begin : g_bad_tables
    $error("ukv_csr: TABLES must be 1 or %0d", NUM_TABLES);
  end

  // Gather the event sources
  logic [    SOURCES-1:0][NUM_STATS-1:0] stat_inc;
  logic [ERR_SOURCES-1:0]                err_valid;
  err_t [ERR_SOURCES-1:0]                err_report;
  logic [    SOURCES-1:0]                inc_valid;
  logic [    SOURCES-1:0][  TABLE_W-1:0] inc_table;
  logic [    SOURCES-1:0]                dec_valid;
  logic [    SOURCES-1:0][  TABLE_W-1:0] dec_table;

  assign stat_inc = {
    cache_evt.stat_inc,
    tx_evt.stat_inc,
    rxq_evt.stat_inc,
    rd_evt.stat_inc,
    lock_evt.stat_inc,
    val_evt.stat_inc,
    ctx_evt.stat_inc,
    rx_evt.stat_inc
  };
  assign err_valid[SOURCES-1:0] = {
    cache_evt.err_valid,
    tx_evt.err_valid,
    rxq_evt.err_valid,
    rd_evt.err_valid,
    lock_evt.err_valid,
    val_evt.err_valid,
    ctx_evt.err_valid,
    rx_evt.err_valid
  };
  assign err_report[SOURCES-1:0] = {
    cache_evt.err,
    tx_evt.err,
    rxq_evt.err,
    rd_evt.err,
    lock_evt.err,
    val_evt.err,
    ctx_evt.err,
    rx_evt.err
  };
  assign inc_valid = {
    cache_evt.inflight_inc,
    tx_evt.inflight_inc,
    rxq_evt.inflight_inc,
    rd_evt.inflight_inc,
    lock_evt.inflight_inc,
    val_evt.inflight_inc,
    ctx_evt.inflight_inc,
    rx_evt.inflight_inc
  };
  assign inc_table = {
    cache_evt.inflight_inc_table,
    tx_evt.inflight_inc_table,
    rxq_evt.inflight_inc_table,
    rd_evt.inflight_inc_table,
    lock_evt.inflight_inc_table,
    val_evt.inflight_inc_table,
    ctx_evt.inflight_inc_table,
    rx_evt.inflight_inc_table
  };
  assign dec_valid = {
    cache_evt.inflight_dec,
    tx_evt.inflight_dec,
    rxq_evt.inflight_dec,
    rd_evt.inflight_dec,
    lock_evt.inflight_dec,
    val_evt.inflight_dec,
    ctx_evt.inflight_dec,
    rx_evt.inflight_dec
  };
  assign dec_table = {
    cache_evt.inflight_dec_table,
    tx_evt.inflight_dec_table,
    rxq_evt.inflight_dec_table,
    rd_evt.inflight_dec_table,
    lock_evt.inflight_dec_table,
    val_evt.inflight_dec_table,
    ctx_evt.inflight_dec_table,
    rx_evt.inflight_dec_table
  };

  // Reset the unit from a registered copy of rst_n, so that the port drives few gates. The
  // request ready and the copy rise together, one cycle after rst_n. The copy is still high in the
  // first cycle of reset, so the ready and the valids are also gated with rst_n itself.
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // Accept a request every cycle out of reset
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign mmio.req_ready = rst_n && ready_q;

  // Register the request
  logic                    req_valid_q;
  logic                    req_write_q;
  logic [BAR_OFFSET_W-1:0] req_addr_q;
  logic [            31:0] req_wdata_q;
  logic [             3:0] req_be_q;
  logic                    lifetime_write;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= mmio.req_valid && mmio.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (mmio.req_valid && ready_q) begin
      req_write_q <= mmio.req_write;
      req_addr_q  <= {mmio.req_addr[BAR_OFFSET_W-1:2], 2'b00};
      req_wdata_q <= mmio.req_wdata;
      req_be_q    <= mmio.req_be;
    end
  end

  // Global registers
  logic                    engine_enable_q;
  logic [            47:0] mac_q;
  logic [            31:0] ip_q;
  logic [            15:0] udp_port_q;
  logic [            31:0] cpl_timeout_q;
  logic [            31:0] lease_q;
  logic [            15:0] backoff_base_q;
  logic [             3:0] backoff_max_q;
  logic [   ATTEMPT_W-1:0] retry_budget_q;
  logic [ERR_BUDGET_W-1:0] error_budget_q;
  logic [            31:0] lifetime_q;
  logic [QUARANTINE_W-1:0] quarantine_max_q;
  logic [            63:2] msi_addr_q;
  logic [            31:0] msi_data_q;
  logic                    msi_enable_q;

  // Error log contents
  logic                    log_valid;
  logic                    log_overflow;
  err_t                    log_err;
  logic [            31:0] log_count;

  // Decode the global registers
  logic                    global_hit;
  logic                    global_read_only;
  logic [            31:0] global_word;

  always_comb begin
    global_hit       = 1'b1;
    global_read_only = 1'b0;
    global_word      = '0;
    case (req_addr_q)
      REG_ID: begin
        global_word      = ID_VALUE;
        global_read_only = 1'b1;
      end
      REG_CTRL:           global_word[CTRL_ENABLE] = engine_enable_q;
      REG_BUILD: begin
        global_word      = BUILD_VALUE;
        global_read_only = 1'b1;
      end
      REG_CACHE_CAP: begin
        global_word      = CACHE_CAP_VALUE;
        global_read_only = 1'b1;
      end
      REG_MAC_LO:         global_word = mac_q[31:0];
      REG_MAC_HI:         global_word = 32'(mac_q[47:32]);
      REG_IP_ADDR:        global_word = ip_q;
      REG_UDP_PORT:       global_word = 32'(udp_port_q);
      REG_CPL_TIMEOUT:    global_word = cpl_timeout_q;
      REG_LEASE:          global_word = lease_q;
      REG_BACKOFF_BASE:   global_word = 32'(backoff_base_q);
      REG_BACKOFF_MAX:    global_word = 32'(backoff_max_q);
      REG_RETRY_BUDGET:   global_word = 32'(retry_budget_q);
      REG_ERROR_BUDGET:   global_word = 32'(error_budget_q);
      REG_LIFETIME:       global_word = lifetime_q;
      REG_QUARANTINE_MAX: global_word = 32'(quarantine_max_q);
      REG_MSI_ADDR_LO:    global_word = {msi_addr_q[31:2], 2'b00};
      REG_MSI_ADDR_HI:    global_word = msi_addr_q[63:32];
      REG_MSI_DATA:       global_word = msi_data_q;
      REG_MSI_CTRL:       global_word[MSI_CTRL_ENABLE] = msi_enable_q;
      REG_ERR_STATUS: begin
        global_word[ERR_STATUS_VALID]    = log_valid;
        global_word[ERR_STATUS_OVERFLOW] = log_overflow;
      end
      REG_ERR_CODE: begin
        global_word      = 32'(log_err.code);
        global_read_only = 1'b1;
      end
      REG_ERR_ADDR_LO: begin
        global_word      = log_err.addr[31:0];
        global_read_only = 1'b1;
      end
      REG_ERR_ADDR_HI: begin
        global_word      = log_err.addr[63:32];
        global_read_only = 1'b1;
      end
      REG_ERR_INFO: begin
        global_word      = log_err.info;
        global_read_only = 1'b1;
      end
      REG_ERR_COUNT: begin
        global_word      = log_count;
        global_read_only = 1'b1;
      end
      default:            global_hit = 1'b0;
    endcase
  end

  // Decode the table descriptors
  logic [STRIDE_SHIFT+TABLE_W-1:0]       table_offset;
  logic                                  table_region;
  logic [             TABLE_W-1:0]       table_index;
  logic [        BAR_OFFSET_W-1:0]       table_reg;
  logic                                  table_present;
  logic                                  table_hit;
  logic                                  table_read_only;
  logic [                    31:0]       table_word;
  logic [          NUM_TABLES-1:0][31:0] table_words;

  assign table_offset = (STRIDE_SHIFT + TABLE_W)'(req_addr_q - REG_TABLE_BASE);
  assign table_region = (req_addr_q >= REG_TABLE_BASE) && ({1'b0, req_addr_q} < TABLE_END);
  assign table_index = table_offset[STRIDE_SHIFT+:TABLE_W];
  assign table_reg = BAR_OFFSET_W'(table_offset[STRIDE_SHIFT-1:0]);
  assign table_present = 32'(table_index) < TABLES;
  assign table_word = table_present ? table_words[table_index] : '0;

  always_comb begin
    table_hit       = table_region;
    table_read_only = 1'b0;
    case (table_reg)
      REG_TBL_BASE_LO, REG_TBL_BASE_HI, REG_TBL_GEOMETRY, REG_TBL_REQ_ID, REG_TBL_CTRL: ;
      REG_TBL_INFLIGHT: table_read_only = 1'b1;
      default: table_hit = 1'b0;
    endcase
  end

  // Decode the statistics
  logic [STAT_SHIFT+STAT_INDEX_W-1:0] stat_offset;
  logic                               stat_hit;
  logic [           STAT_INDEX_W-1:0] stat_index;

  assign stat_offset = (STAT_SHIFT + STAT_INDEX_W)'(req_addr_q - REG_STAT_BASE);
  assign stat_hit = (req_addr_q >= REG_STAT_BASE) && ({1'b0, req_addr_q} < STAT_END);
  assign stat_index = stat_offset[STAT_SHIFT+:STAT_INDEX_W];

  // Classify the access
  // Absent descriptors of the one-table build read as zero and ignore writes without a log
  // entry, because they are part of the map.
  logic        mapped;
  logic        read_only;
  logic        access_error;
  logic        write_en;
  logic [31:0] write_mask;
  logic [31:0] current_word;
  logic [31:0] merged;

  assign mapped = global_hit || table_hit || stat_hit;
  assign read_only = global_hit ? global_read_only : table_hit ? table_read_only : 1'b1;
  assign access_error = req_valid_q &&
      (!mapped || (req_write_q && read_only && !(table_hit && !table_present)));
  assign write_en = req_valid_q && req_write_q && mapped && !read_only;
  assign write_mask = {{8{req_be_q[3]}}, {8{req_be_q[2]}}, {8{req_be_q[1]}}, {8{req_be_q[0]}}};
  assign current_word = global_hit ? global_word : table_word;
  assign merged = (current_word & ~write_mask) | (req_wdata_q & write_mask);

  // Write the global registers
  // Retry budget and quarantine bound 0 are stored as 1 so that cfg is a plain register.
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      engine_enable_q  <= 1'b0;
      mac_q            <= '0;
      ip_q             <= '0;
      udp_port_q       <= UDP_PORT_RESET;
      cpl_timeout_q    <= CPL_TIMEOUT_RESET;
      lease_q          <= LEASE_RESET;
      backoff_base_q   <= BACKOFF_BASE_RESET;
      backoff_max_q    <= BACKOFF_MAX_RESET;
      retry_budget_q   <= RETRY_BUDGET_RESET;
      error_budget_q   <= ERROR_BUDGET_RESET;
      lifetime_q       <= LIFETIME_RESET;
      quarantine_max_q <= QUARANTINE_MAX_RESET;
      msi_addr_q       <= '0;
      msi_data_q       <= '0;
      msi_enable_q     <= 1'b0;
    end else if (write_en && global_hit) begin
      case (req_addr_q)
        REG_CTRL:         engine_enable_q <= merged[CTRL_ENABLE];
        REG_MAC_LO:       mac_q[31:0] <= merged;
        REG_MAC_HI:       mac_q[47:32] <= merged[15:0];
        REG_IP_ADDR:      ip_q <= merged;
        REG_UDP_PORT:     udp_port_q <= merged[15:0];
        REG_CPL_TIMEOUT:  cpl_timeout_q <= merged;
        REG_LEASE:        lease_q <= merged;
        REG_BACKOFF_BASE: backoff_base_q <= merged[15:0];
        REG_BACKOFF_MAX:  backoff_max_q <= merged[3:0];
        REG_ERROR_BUDGET: error_budget_q <= merged[ERR_BUDGET_W-1:0];
        REG_LIFETIME:     lifetime_q <= merged;
        REG_QUARANTINE_MAX: begin
          quarantine_max_q <= (merged[QUARANTINE_W-1:0] == '0) ? QUARANTINE_W'(1) :
              merged[QUARANTINE_W-1:0];
        end
        REG_RETRY_BUDGET: begin
          retry_budget_q <= (merged[ATTEMPT_W-1:0] == '0) ? ATTEMPT_W'(1) : merged[ATTEMPT_W-1:0];
        end
        REG_MSI_ADDR_LO:  msi_addr_q[31:2] <= merged[31:2];
        REG_MSI_ADDR_HI:  msi_addr_q[63:32] <= merged;
        REG_MSI_DATA:     msi_data_q <= merged;
        REG_MSI_CTRL:     msi_enable_q <= merged[MSI_CTRL_ENABLE];
        default:          ;
      endcase
    end
  end

  // A LIFETIME write flushes the cache entries of every table
  assign lifetime_write = write_en && global_hit && (req_addr_q == REG_LIFETIME);

  // Clear the error status
  logic status_write;
  logic clear_valid;
  logic clear_overflow;

  assign status_write = req_valid_q && req_write_q && (req_addr_q == REG_ERR_STATUS);
  assign clear_valid = status_write && req_wdata_q[ERR_STATUS_VALID] &&
      write_mask[ERR_STATUS_VALID];
  assign clear_overflow = status_write && req_wdata_q[ERR_STATUS_OVERFLOW] &&
      write_mask[ERR_STATUS_OVERFLOW];

  // Table descriptors
  table_cfg_t [NUM_TABLES-1:0] table_cfgs;
  logic       [NUM_TABLES-1:0] table_flush;

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table
    if (t < TABLES) begin : g_present
      logic [SOURCES-1:0] table_inc;
      logic [SOURCES-1:0] table_dec;

      for (genvar s = 0; s < SOURCES; s++) begin : g_source
        assign table_inc[s] = inc_valid[s] && (inc_table[s] == TABLE_W'(t));
        assign table_dec[s] = dec_valid[s] && (dec_table[s] == TABLE_W'(t));
      end

      ukv_csr_table #(
          .PUT_EN (PUT_EN),
          .IDO_EN (IDO_EN),
          .SOURCES(SOURCES)
      ) u_table (
          .clk         (clk),
          .rst_n       (unit_rst_n),
          .write_en    (write_en && table_hit && (table_index == TABLE_W'(t))),
          .reg_offset  (table_reg),
          .write_data  (merged),
          .read_word   (table_words[t]),
          .inflight_inc(table_inc),
          .inflight_dec(table_dec),
          .flush_all   (lifetime_write),
          .table_cfg   (table_cfgs[t]),
          .flush       (table_flush[t])
      );
    end else begin : g_absent
      assign table_words[t] = '0;
      assign table_cfgs[t]  = '0;
      assign table_flush[t] = 1'b0;
    end
  end

  // Statistics
  logic [31:0] stat_word;

  ukv_csr_stats #(
      .SOURCES(SOURCES)
  ) u_stats (
      .clk     (clk),
      .rst_n   (unit_rst_n),
      .stat_inc(stat_inc),
      .rd_en   (req_valid_q && !req_write_q && stat_hit),
      .rd_index(stat_index),
      .rd_high (stat_offset[STAT_SHIFT-1]),
      .rd_data (stat_word)
  );

  // Report own access errors
  assign err_valid[ERR_SOURCE_CSR] = access_error;
  assign err_report[ERR_SOURCE_CSR] = '{
          code: ERR_MMIO,
          addr: ADDR_W'(req_addr_q),
          info: {15'd0, req_write_q, 6'b000001, 10'd1}
      };

  // Error log
  logic [63:0] msi_req_addr;
  logic [31:0] msi_req_data;
  logic        msi_valid;

  ukv_csr_errlog #(
      .SOURCES(ERR_SOURCES)
  ) u_errlog (
      .clk           (clk),
      .rst_n         (unit_rst_n),
      .report_valid  (err_valid),
      .report        (err_report),
      .clear_valid   (clear_valid),
      .clear_overflow(clear_overflow),
      .msi_enable    (msi_enable_q),
      .msi_addr      ({msi_addr_q, 2'b00}),
      .msi_data      (msi_data_q),
      .log_valid     (log_valid),
      .log_overflow  (log_overflow),
      .log_err       (log_err),
      .log_count     (log_count),
      .msi_valid     (msi_valid),
      .msi_ready     (msi.ready),
      .msi_req_addr  (msi_req_addr),
      .msi_req_data  (msi_req_data)
  );

  assign msi.valid = rst_n && unit_rst_n && msi_valid;
  assign msi.addr  = msi_req_addr;
  assign msi.data  = msi_req_data;

  // Hold the read word
  logic        word_valid_q;
  logic        word_stat_q;
  logic [31:0] word_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= req_valid_q && !req_write_q;
    end
  end

  always_ff @(posedge clk) begin
    word_stat_q <= stat_hit;
    word_q      <= global_hit ? global_word : table_hit ? table_word : '0;
  end

  // Return the read data
  logic        rsp_valid_q;
  logic [31:0] rsp_rdata_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= word_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    rsp_rdata_q <= word_stat_q ? stat_word : word_q;
  end

  assign mmio.rsp_valid = rst_n && unit_rst_n && rsp_valid_q;
  assign mmio.rsp_rdata = rsp_rdata_q;

  // Drive the configuration straight from the registers
  assign cfg.cfg = '{
          tables: table_cfgs,
          mac: mac_q,
          ip: ip_q,
          udp_port: udp_port_q,
          engine_enable: engine_enable_q,
          cpl_timeout: cpl_timeout_q,
          lease: lease_q,
          backoff_base: backoff_base_q,
          backoff_max: backoff_max_q,
          retry_budget: retry_budget_q,
          error_budget: error_budget_q,
          lifetime: lifetime_q,
          quarantine_max: quarantine_max_q,
          completer_id: pcie_completer_id,
          cache_flush: table_flush
      };

endmodule
