// Register block unit testbench wrapper

module ukv_csr_tb
  import ukv_pkg::*;
#(
    parameter bit          PUT_EN = 1'b1,
    parameter bit          IDO_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                    mmio_req_valid,
    output logic                    mmio_req_ready,
    input  logic                    mmio_req_write,
    input  logic [BAR_OFFSET_W-1:0] mmio_req_addr,
    input  logic [            31:0] mmio_req_wdata,
    input  logic [             3:0] mmio_req_be,
    output logic                    mmio_rsp_valid,
    output logic [            31:0] mmio_rsp_rdata,

    // Interrupt request
    output logic        msi_valid,
    input  logic        msi_ready,
    output logic [63:0] msi_addr,
    output logic [31:0] msi_data,

    // Event sources in the order rx, ctx, val, lock, rd, rxq, tx, cache
    input logic [7:0][NUM_STATS-1:0] stat_inc,
    input logic [7:0]                err_valid,
    input logic [7:0][          3:0] err_code,
    input logic [7:0][         63:0] err_addr,
    input logic [7:0][         31:0] err_info,

    // Configuration fields the tests look at
    output logic [ERR_BUDGET_W-1:0]                         cfg_error_budget,
    output logic [  NUM_TABLES-1:0][$bits(table_cfg_t)-1:0] cfg_tables,
    output logic [  NUM_TABLES-1:0]                         cfg_cache_flush
);

  // Hold the clock until the bench drives reset. The bench raises the clock at
  // time zero, and with random initial values that can be a rising edge while
  // rst_n still holds a random value, which would fire the checker on random
  // state.
  logic reset_seen = 1'b0;
  logic core_clk;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign core_clk = clk & (reset_seen | !rst_n);

  localparam int unsigned SOURCES = 8;

  ukv_mmio_if mmio_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_cfg_if cfg_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_msi_if msi_bus (
      .clk  (core_clk),
      .rst_n(rst_n)
  );
  ukv_event_if evt_bus[SOURCES] (
      .clk  (core_clk),
      .rst_n(rst_n)
  );

  // Drive the register access
  assign mmio_bus.req_valid = mmio_req_valid;
  assign mmio_bus.req_write = mmio_req_write;
  assign mmio_bus.req_addr  = mmio_req_addr;
  assign mmio_bus.req_wdata = mmio_req_wdata;
  assign mmio_bus.req_be    = mmio_req_be;
  assign mmio_req_ready     = mmio_bus.req_ready;
  assign mmio_rsp_valid     = mmio_bus.rsp_valid;
  assign mmio_rsp_rdata     = mmio_bus.rsp_rdata;

  // Pass the interrupt request out
  assign msi_valid          = msi_bus.valid;
  assign msi_addr           = msi_bus.addr;
  assign msi_data           = msi_bus.data;
  assign msi_bus.ready      = msi_ready;

  // Drive the event sources, with no in-flight changes
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    assign evt_bus[source].stat_inc           = stat_inc[source];
    assign evt_bus[source].err_valid          = err_valid[source];
    assign evt_bus[source].err.code           = err_code_e'(err_code[source]);
    assign evt_bus[source].err.addr           = err_addr[source];
    assign evt_bus[source].err.info           = err_info[source];
    assign evt_bus[source].inflight_inc       = 1'b0;
    assign evt_bus[source].inflight_inc_table = '0;
    assign evt_bus[source].inflight_dec       = 1'b0;
    assign evt_bus[source].inflight_dec_table = '0;
  end

  // Show the configuration
  assign cfg_error_budget = cfg_bus.cfg.error_budget;
  assign cfg_cache_flush  = cfg_bus.cfg.cache_flush;
  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_table
    assign cfg_tables[table_index] = cfg_bus.cfg.tables[table_index];
  end

  ukv_csr #(
      .PUT_EN(PUT_EN),
      .IDO_EN(IDO_EN),
      .TABLES(TABLES)
  ) u_csr (
      .clk              (core_clk),
      .rst_n            (rst_n),
      .pcie_completer_id(16'h0100),
      .mmio             (mmio_bus.dst),
      .cfg              (cfg_bus.csr),
      .msi              (msi_bus.src),
      .rx_evt           (evt_bus[0].csr),
      .ctx_evt          (evt_bus[1].csr),
      .val_evt          (evt_bus[2].csr),
      .lock_evt         (evt_bus[3].csr),
      .rd_evt           (evt_bus[4].csr),
      .rxq_evt          (evt_bus[5].csr),
      .tx_evt           (evt_bus[6].csr),
      .cache_evt        (evt_bus[7].csr)
  );

endmodule
