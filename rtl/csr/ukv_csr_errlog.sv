// Error log and interrupt request

module ukv_csr_errlog
  import ukv_pkg::*;
#(
    parameter int unsigned SOURCES = 8
) (
    input logic clk,
    input logic rst_n,

    // Reports, source 0 has the highest priority
    input logic [SOURCES-1:0] report_valid,
    input err_t [SOURCES-1:0] report,

    // ERR_STATUS write-one-to-clear
    input logic clear_valid,
    input logic clear_overflow,

    // Interrupt settings
    input logic        msi_enable,
    input logic [63:0] msi_addr,
    input logic [31:0] msi_data,

    // Log contents
    output logic        log_valid,
    output logic        log_overflow,
    output err_t        log_err,
    output logic [31:0] log_count,

    // Interrupt request
    output logic        msi_valid,
    input  logic        msi_ready,
    output logic [63:0] msi_req_addr,
    output logic [31:0] msi_req_data
);

  localparam int unsigned AMOUNT_W = $clog2(SOURCES + 1);

  // Register the reports
  logic [SOURCES-1:0] report_valid_q;
  err_t [SOURCES-1:0] report_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid_q <= '0;
    end else begin
      report_valid_q <= report_valid;
    end
  end

  always_ff @(posedge clk) begin
    report_q <= report;
  end

  // Pick the lowest source and count them all
  err_t                first;
  logic [AMOUNT_W-1:0] amount;

  always_comb begin
    first  = report_q[0];
    amount = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (report_valid_q[s]) begin
        first = report_q[s];
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      amount = amount + AMOUNT_W'(report_valid_q[s]);
    end
  end

  logic                any_q;
  logic                many_q;
  logic [AMOUNT_W-1:0] amount_q;
  err_t                first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_q    <= 1'b0;
      many_q   <= 1'b0;
      amount_q <= '0;
    end else begin
      any_q    <= |report_valid_q;
      many_q   <= amount > AMOUNT_W'(1);
      amount_q <= amount;
    end
  end

  always_ff @(posedge clk) begin
    first_q <= first;
  end

  // Update the log
  // A clear and a new error in the same cycle: the clear is applied first, so the new error
  // is captured rather than lost.
  logic        valid_q;
  logic        overflow_q;
  err_t        err_q;
  logic [31:0] count_q;
  logic        kept_valid;
  logic        capture;
  logic [32:0] count_sum;

  assign kept_valid = valid_q && !clear_valid;
  assign capture = any_q && !kept_valid;
  assign count_sum = {1'b0, count_q} + 33'(amount_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q    <= 1'b0;
      overflow_q <= 1'b0;
      err_q      <= '0;
      count_q    <= '0;
    end else begin
      valid_q <= kept_valid || any_q;
      overflow_q <= (overflow_q && !clear_overflow) || (any_q && kept_valid) || (capture && many_q);
      if (capture) begin
        err_q <= first_q;
      end
      count_q <= count_sum[32] ? '1 : count_sum[31:0];
    end
  end

  assign log_valid = valid_q;
  assign log_overflow = overflow_q;
  assign log_err = err_q;
  assign log_count = count_q;

  // Request one interrupt per capture
  // Captures are counted rather than flagged, because the host can clear the log and a new
  // error can be captured while ukv_wr still holds the previous request.
  localparam int unsigned OWED_W = 8;

  logic [OWED_W-1:0] msi_owed_q;
  logic              msi_pending;
  logic [      63:0] msi_addr_q;
  logic [      31:0] msi_data_q;
  logic              msi_raise;
  logic              msi_taken;

  assign msi_raise   = capture && msi_enable;
  assign msi_taken   = msi_pending && msi_ready;
  assign msi_pending = msi_owed_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msi_owed_q <= '0;
    end else if (msi_raise && !msi_taken) begin
      if (msi_owed_q != '1) begin
        msi_owed_q <= msi_owed_q + 1'b1;
      end
    end else if (!msi_raise && msi_taken) begin
      msi_owed_q <= msi_owed_q - 1'b1;
    end
  end

  // Latch the target so it holds while the request waits
  always_ff @(posedge clk) begin
    if ((msi_raise && !msi_pending) || msi_taken) begin
      msi_addr_q <= msi_addr;
      msi_data_q <= msi_data;
    end
  end

  assign msi_valid = msi_pending;
  assign msi_req_addr = msi_addr_q;
  assign msi_req_data = msi_data_q;

endmodule
