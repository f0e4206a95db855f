// Reset from unknown state

// Every register and macro starts unknown. Data inputs stay unknown throughout
// while every valid is low, so a control output that leans on idle data is seen
// too. Set RESET_CYCLES to 0 to see the check fail.
module ukv_reset_x_tb;
  import ukv_pkg::*;

  parameter int unsigned UNKNOWN_CYCLES = 2;
  parameter int unsigned RESET_CYCLES = 8;
  parameter int unsigned CHECK_CYCLES = 256;
  parameter realtime PERIOD = 2.604ns;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  logic [DATA_W-1:0] mac_rx_tdata;
  logic [BE_W-1:0] mac_rx_tkeep;
  logic mac_rx_tlast;
  logic mac_rx_tuser;
  logic mac_rx_tvalid;
  logic mac_rx_tready;
  logic [DATA_W-1:0] mac_tx_tdata;
  logic [BE_W-1:0] mac_tx_tkeep;
  logic mac_tx_tlast;
  logic mac_tx_tvalid;
  logic mac_tx_tready;
  logic pcie_tx_valid;
  logic pcie_tx_ready;
  logic pcie_tx_sop;
  logic pcie_tx_eop;
  logic [2:0] pcie_tx_type;
  logic [63:0] pcie_tx_addr;
  logic [9:0] pcie_tx_len;
  logic [3:0] pcie_tx_first_be;
  logic [3:0] pcie_tx_last_be;
  logic [9:0] pcie_tx_tag;
  logic [15:0] pcie_tx_req_id;
  logic [15:0] pcie_tx_cpl_id;
  logic pcie_tx_ro;
  logic pcie_tx_ido;
  logic [2:0] pcie_tx_cpl_status;
  logic [11:0] pcie_tx_byte_count;
  logic [6:0] pcie_tx_lower_addr;
  logic [DATA_W-1:0] pcie_tx_data;
  logic [BE_W-1:0] pcie_tx_be;
  logic pcie_rx_valid;
  logic pcie_rx_ready;
  logic pcie_rx_sop;
  logic pcie_rx_eop;
  logic [2:0] pcie_rx_type;
  logic [63:0] pcie_rx_addr;
  logic [9:0] pcie_rx_len;
  logic [3:0] pcie_rx_first_be;
  logic [3:0] pcie_rx_last_be;
  logic [9:0] pcie_rx_tag;
  logic [15:0] pcie_rx_req_id;
  logic [15:0] pcie_rx_cpl_id;
  logic pcie_rx_ro;
  logic pcie_rx_ido;
  logic [2:0] pcie_rx_cpl_status;
  logic [11:0] pcie_rx_byte_count;
  logic [6:0] pcie_rx_lower_addr;
  logic [DATA_W-1:0] pcie_rx_data;
  logic [BE_W-1:0] pcie_rx_be;
  logic [5:0] pcie_rx_bar_hit;
  logic [CRED_H_W-1:0] pcie_tx_cred_ph;
  logic [CRED_D_W-1:0] pcie_tx_cred_pd;
  logic [CRED_H_W-1:0] pcie_tx_cred_nph;
  logic [CRED_D_W-1:0] pcie_tx_cred_npd;
  logic [CRED_H_W-1:0] pcie_tx_cred_cplh;
  logic [CRED_D_W-1:0] pcie_tx_cred_cpld;
  logic [CRED_H_W-1:0] pcie_rx_cred_ph;
  logic [CRED_D_W-1:0] pcie_rx_cred_pd;
  logic [CRED_H_W-1:0] pcie_rx_cred_nph;
  logic [CRED_D_W-1:0] pcie_rx_cred_npd;
  logic [15:0] pcie_completer_id;

  ukv_top u_top (.*);

  always #(PERIOD / 2) clk = ~clk;

  // Hold the streams idle with unknown data
  initial begin
    mac_rx_tdata = 'x;
    mac_rx_tkeep = 'x;
    mac_rx_tlast = 1'bx;
    mac_rx_tuser = 1'bx;
    mac_rx_tvalid = 1'b0;
    mac_tx_tready = 1'b0;
    pcie_tx_ready = 1'b0;
    pcie_rx_valid = 1'b0;
    pcie_rx_sop = 1'bx;
    pcie_rx_eop = 1'bx;
    pcie_rx_type = 'x;
    pcie_rx_addr = 'x;
    pcie_rx_len = 'x;
    pcie_rx_first_be = 'x;
    pcie_rx_last_be = 'x;
    pcie_rx_tag = 'x;
    pcie_rx_req_id = 'x;
    pcie_rx_cpl_id = 'x;
    pcie_rx_ro = 1'bx;
    pcie_rx_ido = 1'bx;
    pcie_rx_cpl_status = 'x;
    pcie_rx_byte_count = 'x;
    pcie_rx_lower_addr = 'x;
    pcie_rx_data = 'x;
    pcie_rx_be = 'x;
    pcie_rx_bar_hit = 'x;
    pcie_tx_cred_ph = '0;
    pcie_tx_cred_pd = '0;
    pcie_tx_cred_nph = '0;
    pcie_tx_cred_npd = '0;
    pcie_tx_cred_cplh = '0;
    pcie_tx_cred_cpld = '0;
    pcie_completer_id = 16'h0100;
  end

  int unsigned errors = 0;

  task automatic check_known(input string name, input logic [CRED_D_W-1:0] value, input int unsigned cycle);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $display("reset_x: cycle %0d after reset: %s is %b", cycle, name, value);
    end
  endtask

  task automatic check_low(input string name, input logic [CRED_D_W-1:0] value);
    if (value !== '0) begin
      errors++;
      $display("reset_x: first cycle after reset: %s is %b, not low", name, value);
    end
  endtask

  // Drive reset from unknown, then low, then check every cycle after it rises
  initial begin
    $display("reset_x: reset unknown for %0d cycles, low for %0d, then %0d cycles checked", UNKNOWN_CYCLES,
             RESET_CYCLES, CHECK_CYCLES);
    repeat (UNKNOWN_CYCLES) @(posedge clk);
    if (RESET_CYCLES > 0) begin
      rst_n <= 1'b0;
      repeat (RESET_CYCLES) @(posedge clk);
    end
    rst_n <= 1'b1;
    mac_tx_tready <= 1'b1;
    pcie_tx_ready <= 1'b1;
    $display("reset_x: reset released at %0t", $realtime);

    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("mac_rx_tready", mac_rx_tready, cycle);
      check_known("mac_tx_tvalid", mac_tx_tvalid, cycle);
      check_known("mac_tx_tlast", mac_tx_tlast, cycle);
      check_known("pcie_tx_valid", pcie_tx_valid, cycle);
      check_known("pcie_rx_ready", pcie_rx_ready, cycle);
      check_known("pcie_rx_cred_ph", pcie_rx_cred_ph, cycle);
      check_known("pcie_rx_cred_pd", pcie_rx_cred_pd, cycle);
      check_known("pcie_rx_cred_nph", pcie_rx_cred_nph, cycle);
      check_known("pcie_rx_cred_npd", pcie_rx_cred_npd, cycle);
      if (pcie_tx_valid === 1'b1) begin
        check_known("pcie_tx_sop", pcie_tx_sop, cycle);
        check_known("pcie_tx_eop", pcie_tx_eop, cycle);
      end

      // Check the first cycle after reset against the interface's reset rule
      if (cycle == 0) begin
        check_low("mac_rx_tready", mac_rx_tready);
        check_low("mac_tx_tvalid", mac_tx_tvalid);
        check_low("pcie_tx_valid", pcie_tx_valid);
        check_low("pcie_rx_ready", pcie_rx_ready);
        check_low("pcie_rx_cred_ph", pcie_rx_cred_ph);
        check_low("pcie_rx_cred_pd", pcie_rx_cred_pd);
        check_low("pcie_rx_cred_nph", pcie_rx_cred_nph);
        check_low("pcie_rx_cred_npd", pcie_rx_cred_npd);
      end
      if (cycle % 64 == 63) $display("reset_x: %0d cycles checked, %0d unknown values", cycle + 1, errors);
    end

    if (errors > 0) begin
      $error("reset_x: FAIL, %0d unknown or wrong control values after reset", errors);
    end else begin
      $display("reset_x: PASS, every control output known in %0d cycles after reset", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
