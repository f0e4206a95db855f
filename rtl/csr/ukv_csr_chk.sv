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
    input logic [31:0] log_count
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
  a_ready_after_reset :
  assert property (@(posedge clk) !rst_n |=> !mmio_req_ready && !msi_valid && !mmio_rsp_valid);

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
      assert property (cfg.tables[t] == '0);
    end
    if (!PUT_EN) begin : g_no_put
      a_no_put_enables :
      assert property (!cfg.tables[t].put_enable && !cfg.tables[t].delete_enable);
    end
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
    .log_count     (log_count)
);
