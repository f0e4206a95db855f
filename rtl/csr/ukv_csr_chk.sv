// Register block checker

module ukv_csr_chk
  import ukv_pkg::*;
#(
    parameter bit          PUT_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input logic mmio_req_valid,
    input logic mmio_req_ready,
    input logic mmio_req_write,
    input logic mmio_rsp_valid,

    // Interrupt request
    input logic        msi_valid,
    input logic        msi_ready,
    input logic [63:0] msi_addr,
    input logic [31:0] msi_data,

    // Configuration and log
    // The checker looks at a few cfg fields only.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t        cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        log_valid,
    input logic        clear_valid,
    input logic [31:0] log_count,

    // Register writes that flush cache entries
    input logic                    write_en,
    input logic                    global_hit,
    input logic                    table_hit,
    input logic [     TABLE_W-1:0] table_index,
    input logic [BAR_OFFSET_W-1:0] req_addr,
    input logic [BAR_OFFSET_W-1:0] table_reg,
    input logic [            31:0] merged
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Count reads waiting for their response
  logic [7:0] reads_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + 8'(mmio_req_valid && mmio_req_ready && !mmio_req_write) -
          8'(mmio_rsp_valid);
    end
  end

  // Stay idle in reset and the cycle after
  // Both start in a cycle with rst_n low, so they carry their own disable
  logic quiet;

  assign quiet = !mmio_req_ready && !msi_valid && !mmio_rsp_valid;

  a_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> quiet);
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> quiet);

  // Answer every read, only reads, in a fixed time
  a_rsp_has_read :
  assert property (mmio_rsp_valid |-> reads_open != 0);
  a_read_latency :
  assert property (mmio_req_valid && mmio_req_ready && !mmio_req_write |-> ##3 mmio_rsp_valid);

  // Take a request every cycle, so writes drain at once
  a_always_ready :
  assert property (mmio_req_valid && $past(rst_n) |-> mmio_req_ready);

  // Hold the interrupt request until taken
  a_msi_hold :
  assert property (msi_valid && !msi_ready |=> msi_valid && $stable(msi_addr) && $stable(msi_data));

  // Keep the configuration in range
  a_retry_budget :
  assert property (cfg.retry_budget != '0);

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_table
    a_geometry :
    assert property (cfg.tables[t].geom <= GEOM_W'(GEOM_MAX));
    if (t >= TABLES) begin : g_absent
      a_absent_zero :
      assert property (cfg.tables[t] == '0 && !cfg.cache_flush[t]);
    end
    if (!PUT_EN) begin : g_no_put
      a_no_put_enables :
      assert property (!cfg.tables[t].put_enable && !cfg.tables[t].delete_enable);
    end
  end

  // Step a table's flush generation exactly with its flush pulse, and pulse with every write
  // that flushes it, in the cycle the written values reach cfg
  logic lifetime_write;
  logic table_write;
  logic ctrl_clears;

  assign lifetime_write = write_en && global_hit && (req_addr == REG_LIFETIME);
  assign table_write = write_en && table_hit && (table_reg inside {
      REG_TBL_BASE_LO, REG_TBL_BASE_HI, REG_TBL_GEOMETRY, REG_TBL_REQ_ID, REG_TBL_CTRL
  });
  assign ctrl_clears = !merged[TBL_CTRL_CACHE] || !merged[TBL_CTRL_ENABLE];

  logic [NUM_TABLES-1:0] flush_cause;

  always_comb begin
    for (int t = 0; t < NUM_TABLES; t++) begin
      flush_cause[t] = (t < TABLES) && (lifetime_write || (table_write &&
          (table_index == TABLE_W'(t)) && ((table_reg != REG_TBL_CTRL) || ctrl_clears)));
    end
  end

  for (genvar t = 0; t < NUM_TABLES; t++) begin : g_flush
    a_flush_steps_generation :
    assert property ($past(
        rst_n
    ) |-> cfg.tables[t].flush_gen == $past(
        cfg.tables[t].flush_gen
    ) + FLUSH_GEN_W'(cfg.cache_flush[t]));
    a_flush_with_write :
    assert property (flush_cause[t] |=> cfg.cache_flush[t]);
    a_flush_only_with_write :
    assert property ($past(rst_n) && cfg.cache_flush[t] |-> $past(flush_cause[t]));
    a_flush_with_ctrl :
    assert property (flush_cause[t] && table_write && (table_reg == REG_TBL_CTRL) |=>
        cfg.cache_flush[t] && (cfg.tables[t].cache_enable == $past(
        merged[TBL_CTRL_CACHE]
    )) && (cfg.tables[t].enable == $past(
        merged[TBL_CTRL_ENABLE]
    )));
    a_flush_with_base :
    assert property (flush_cause[t] && table_write && (table_reg == REG_TBL_BASE_LO) |=>
        cfg.cache_flush[t] && (cfg.tables[t].base[31:LINE_SHIFT] == $past(
        merged[31:LINE_SHIFT]
    )));
  end

  // Keep a captured error until cleared
  a_log_sticky :
  assert property (log_valid && !clear_valid |=> log_valid);
  // The log resets from a registered copy of rst_n, so the count may still fall in the first
  // cycle after rst_n rises
  a_count_monotonic :
  assert property ($past(rst_n) |-> log_count >= $past(log_count));

endmodule

bind ukv_csr ukv_csr_chk #(
    .PUT_EN(PUT_EN),
    .TABLES(TABLES)
) u_csr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mmio_req_valid(mmio.req_valid),
    .mmio_req_ready(mmio.req_ready),
    .mmio_req_write(mmio.req_write),
    .mmio_rsp_valid(mmio.rsp_valid),
    .msi_valid     (msi.valid),
    .msi_ready     (msi.ready),
    .msi_addr      (msi.addr),
    .msi_data      (msi.data),
    .cfg           (cfg.cfg),
    .log_valid     (log_valid),
    .clear_valid   (clear_valid),
    .log_count     (log_count),
    .write_en      (write_en),
    .global_hit    (global_hit),
    .table_hit     (table_hit),
    .table_index   (table_index),
    .req_addr      (req_addr_q),
    .table_reg     (table_reg),
    .merged        (merged)
);
