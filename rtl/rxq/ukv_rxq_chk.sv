// Receive queue checker

module ukv_rxq_chk
  import ukv_pkg::*;
#(
    parameter int unsigned ORDER_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic unit_rst_n,

    // Receive stream and credits
    input logic                pcie_rx_valid,
    input logic                pcie_rx_ready,
    input logic                pcie_rx_sop,
    input logic [         2:0] pcie_rx_type,
    input logic [         9:0] pcie_rx_len,
    input logic [CRED_H_W-1:0] pcie_rx_cred_ph,
    input logic [CRED_D_W-1:0] pcie_rx_cred_pd,
    input logic [CRED_H_W-1:0] pcie_rx_cred_nph,
    input logic [CRED_D_W-1:0] pcie_rx_cred_npd,

    // Buffers
    input logic       in_posted,
    input logic [9:0] in_len,
    input logic       posted_push,
    input logic       posted_full,
    input logic [4:0] posted_count,
    input logic       np_push,
    input logic       np_full,
    input logic [4:0] np_count,
    input logic [4:0] pend_count,
    input logic       pend_full,

    // Host request order
    input logic               np_valid,
    input logic               np_supported,
    input logic [ORDER_W-1:0] np_stamp,
    input logic               np_pop,
    input logic [ORDER_W-1:0] write_issued,

    input logic hold_push,
    input logic hold_full,
    input logic hold_valid,
    input logic hold_pop,
    input logic rdata_push,
    input logic rdata_full,

    // Completions to the engine
    input logic               rd_cpl_valid,
    input logic               lock_cpl_valid,
    input logic               cpl_sop,
    input logic [        1:0] cpl_tag_high,
    input logic               out_lock,
    input logic [ORDER_W-1:0] out_stamp,
    input logic [ORDER_W-1:0] write_applied,

    // Register access
    input logic                    mmio_req_valid,
    input logic                    mmio_req_ready,
    input logic                    mmio_req_write,
    input logic [BAR_OFFSET_W-1:0] mmio_req_addr,
    input logic [            31:0] mmio_req_wdata,
    input logic [             3:0] mmio_req_be,

    // Completions to the host
    input logic                  txreq_valid,
    input logic                  txreq_ready,
    input logic                  txreq_sop,
    input logic                  txreq_eop,
    input tlp_hdr_t              txreq_hdr,
    input logic     [DATA_W-1:0] txreq_data,
    input logic     [  BE_W-1:0] txreq_be
);

  // Writes drain at one per cycle, so a held completion leaves within a few cycles
  localparam int unsigned HOLD_BOUND = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Track the credits the host holds
  logic               accepted_sop;
  logic               accepted_posted;
  logic               accepted_nonposted;
  logic        [15:0] posted_dwords;
  logic signed [15:0] host_ph;
  logic signed [15:0] host_pd;
  logic signed [15:0] host_nph;

  assign accepted_sop = pcie_rx_valid && pcie_rx_ready && pcie_rx_sop;
  assign accepted_posted = accepted_sop && (pcie_rx_type == TLP_MWR);
  assign accepted_nonposted = accepted_sop && (pcie_rx_type == TLP_MRD || pcie_rx_type == TLP_CAS);
  assign posted_dwords = (pcie_rx_len == '0) ? 16'd1024 : 16'(pcie_rx_len);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_ph  <= '0;
      host_pd  <= '0;
      host_nph <= '0;
    end else begin
      host_ph <= host_ph + 16'(pcie_rx_cred_ph) - 16'(accepted_posted);
      host_pd <= host_pd + 16'(pcie_rx_cred_pd) -
          (accepted_posted ? ((posted_dwords + 16'd3) >> 2) : 16'd0);
      host_nph <= host_nph + 16'(pcie_rx_cred_nph) - 16'(accepted_nonposted);
    end
  end

  // Stay idle in reset and the cycle after
  // Both start in a cycle with rst_n low, so they carry their own disable. The edge at time zero
  // starts no attempt of the second check, because the testbench may clock the unit before rst_n
  // is driven.
  logic clocked = 1'b0;
  logic link_quiet;
  logic units_quiet;

  always_ff @(posedge clk) begin
    clocked <= 1'b1;
  end

  assign link_quiet = !pcie_rx_ready && pcie_rx_cred_ph == '0 && pcie_rx_cred_pd == '0 &&
      pcie_rx_cred_nph == '0 && pcie_rx_cred_npd == '0;
  assign units_quiet = !rd_cpl_valid && !lock_cpl_valid && !mmio_req_valid && !txreq_valid;

  a_idle_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> link_quiet && units_quiet);
  a_idle_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && clocked |=> link_quiet && units_quiet);

  // Never hold the receive stream
  a_ready :
  assert property ($past(rst_n) |-> pcie_rx_ready);

  // Keep the host within the buffers
  localparam logic signed [15:0] PH_MAX = 16'(RXQ_POSTED_ENTRIES);
  localparam logic signed [15:0] PD_MAX = 16'(RXQ_POSTED_DATA_CREDITS);
  localparam logic signed [15:0] NPH_MAX = 16'(RXQ_NONPOSTED_ENTRIES);

  a_posted_credits :
  assert property (host_ph >= 16'sd0 && host_ph <= PH_MAX);
  a_posted_data_credits :
  assert property (host_pd >= 16'sd0 && host_pd <= PD_MAX);
  a_nonposted_credits :
  assert property (host_nph >= 16'sd0 && host_nph <= NPH_MAX);

  // Lose nothing
  a_posted_room :
  assert property (!(posted_push && posted_full));
  a_nonposted_room :
  assert property (!(np_push && np_full));
  a_hold_room :
  assert property (!(hold_push && hold_full));
  a_rdata_room :
  assert property (!(rdata_push && rdata_full));
  a_hold_bounded :
  assert property (hold_valid |-> ##[0:HOLD_BOUND] hold_pop);

  // Return every credit exactly once
  // Each credit is with the host, in the input register, in a buffer or in the release
  // register, and the four add up to what was announced once the announcement is out. The
  // buffers follow the unit's own reset, so the totals are checked from the second cycle after
  // unit_rst_n rises, when the announcement is on the release outputs.
  logic [15:0] in_dwords;
  logic [15:0] ph_total;
  logic [15:0] pd_total;
  logic [15:0] nph_total;

  assign ph_total = 16'(host_ph) + 16'(in_posted) + 16'(posted_count) + 16'(pcie_rx_cred_ph);
  assign in_dwords = (in_len == '0) ? 16'd1024 : 16'(in_len);
  assign pd_total = 16'(host_pd) + (in_posted ? ((in_dwords + 16'd3) >> 2) : 16'd0) +
      16'(posted_count) + 16'(pcie_rx_cred_pd);
  assign nph_total = 16'(host_nph) + 16'(np_push) + 16'(np_count) + 16'(pend_count) +
      16'(pcie_rx_cred_nph);

  a_posted_exactly_once :
  assert property ($past(unit_rst_n) && $past(unit_rst_n, 2) |-> ph_total == 16'(PH_MAX));
  a_posted_data_exactly_once :
  assert property ($past(unit_rst_n) && $past(unit_rst_n, 2) |-> pd_total == 16'(PD_MAX));
  a_nonposted_exactly_once :
  assert property ($past(unit_rst_n) && $past(unit_rst_n, 2) |-> nph_total == 16'(NPH_MAX));

  // Serve host requests in arrival order
  // np_stamp counts the writes received before the head request, write_issued the writes
  // taken, so their difference is the number of earlier writes still queued.
  logic [ORDER_W-1:0] earlier_writes;
  logic               np_ordered;
  logic               read_offered;
  logic               write_offered;

  assign earlier_writes = np_stamp - write_issued;
  assign np_ordered = np_valid && (earlier_writes == '0);
  assign read_offered = mmio_req_valid && !mmio_req_write;
  assign write_offered = mmio_req_valid && mmio_req_write;

  a_earlier_writes_range :
  assert property (np_valid |-> earlier_writes <= ORDER_W'(RXQ_POSTED_ENTRIES));
  a_read_after_earlier_writes :
  assert property (read_offered |-> np_ordered && np_supported);
  a_read_before_later_writes :
  assert property (np_ordered && np_supported |-> read_offered);
  a_write_not_past_read :
  assert property (write_offered |-> !(np_ordered && np_supported));
  a_earlier_write_drains :
  assert property (np_valid && !np_ordered && mmio_req_ready |-> write_offered);
  a_pending_room :
  assert property (np_valid |-> !pend_full);

  // Host read at the head while a host write received before it is not yet applied
  c_read_behind_write :
  cover property (np_valid && np_supported && (np_stamp != write_applied));

  // Host read waiting at the head behind a host write not yet taken
  c_read_held_behind_write :
  cover property (np_valid && np_supported && (earlier_writes != '0) && !np_pop);

  // Bound the wait of the request at the head
  localparam int unsigned HEAD_BOUND = RXQ_POSTED_ENTRIES;
  logic [7:0] head_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || np_pop || !np_valid) begin
      head_wait_q <= '0;
    end else if (mmio_req_ready && head_wait_q != '1) begin
      head_wait_q <= head_wait_q + 1'b1;
    end
  end

  a_head_bounded :
  assert property (head_wait_q <= 8'(HEAD_BOUND));

  // Deliver a completion only after the writes ahead of it
  logic [ORDER_W-1:0] out_wait;

  assign out_wait = out_stamp - write_applied;

  a_after_writes :
  assert property (rd_cpl_valid || lock_cpl_valid |-> out_wait == '0 || out_wait[ORDER_W-1]);

  // Route by tag bits 9 and 8
  a_one_port :
  assert property (!(rd_cpl_valid && lock_cpl_valid));
  a_rd_port :
  assert property (rd_cpl_valid |-> !out_lock);
  a_lock_port :
  assert property (lock_cpl_valid |-> out_lock);
  a_rd_tag :
  assert property (rd_cpl_valid && cpl_sop |->
      cpl_tag_high == TAG_READ_GEN0 || cpl_tag_high == TAG_READ_GEN1);
  a_lock_tag :
  assert property (lock_cpl_valid && cpl_sop |-> cpl_tag_high == TAG_LOCK);

  // Hold register requests until taken
  a_mmio_hold :
  assert property (mmio_req_valid && !mmio_req_ready |=> mmio_req_valid && $stable(
      mmio_req_write
  ) && $stable(
      mmio_req_addr
  ) && $stable(
      mmio_req_be
  ) && (!mmio_req_write || $stable(
      mmio_req_wdata
  )));

  // Hold completions until taken
  a_txreq_hold :
  assert property (txreq_valid && !txreq_ready |=> txreq_valid && $stable(
      txreq_hdr
  ) && $stable(
      txreq_data
  ) && $stable(
      txreq_be
  ));
  a_txreq_single :
  assert property (txreq_valid |-> txreq_sop && txreq_eop);
  a_txreq_type :
  assert property (txreq_valid |-> txreq_hdr.ttype == TLP_CPL || txreq_hdr.ttype == TLP_CPLD);

endmodule

bind ukv_rxq ukv_rxq_chk u_rxq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .unit_rst_n      (unit_rst_n),
    .pcie_rx_valid   (pcie_rx_valid),
    .pcie_rx_ready   (pcie_rx_ready),
    .pcie_rx_sop     (pcie_rx_sop),
    .pcie_rx_type    (pcie_rx_type),
    .pcie_rx_len     (pcie_rx_len),
    .pcie_rx_cred_ph (pcie_rx_cred_ph),
    .pcie_rx_cred_pd (pcie_rx_cred_pd),
    .pcie_rx_cred_nph(pcie_rx_cred_nph),
    .pcie_rx_cred_npd(pcie_rx_cred_npd),
    .in_posted       (u_host.is_posted),
    .in_len          (u_host.req_hdr.len_dw),
    .posted_push     (u_host.posted_ok),
    .posted_full     (u_host.posted_full),
    .posted_count    (5'(u_host.u_posted.count_q)),
    .np_push         (u_host.is_nonposted),
    .np_full         (u_host.np_full),
    .np_count        (5'(u_host.u_nonposted.count_q)),
    .pend_count      (5'(u_host.u_pending.count_q)),
    .pend_full       (u_host.pend_full),
    .np_valid        (u_host.np_valid),
    .np_supported    (u_host.np_head.supported),
    .np_stamp        (u_host.np_head.stamp),
    .np_pop          (u_host.np_pop),
    .write_issued    (u_host.issued_q),
    .hold_push       (u_cpl.hold_push),
    .hold_full       (u_cpl.hold_full),
    .hold_valid      (u_cpl.hold_valid),
    .hold_pop        (u_cpl.hold_pop),
    .rdata_push      (mmio.rsp_valid),
    .rdata_full      (u_host.rdata_full),
    .rd_cpl_valid    (rd_cpl.valid),
    .lock_cpl_valid  (lock_cpl.valid),
    .cpl_sop         (rd_cpl.sop),
    .cpl_tag_high    (rd_cpl.hdr.tag[TAG_W-1-:2]),
    .out_lock        (u_cpl.out_q.lock),
    .out_stamp       (u_cpl.out_q.stamp),
    .write_applied   (write_applied),
    .mmio_req_valid  (mmio.req_valid),
    .mmio_req_ready  (mmio.req_ready),
    .mmio_req_write  (mmio.req_write),
    .mmio_req_addr   (mmio.req_addr),
    .mmio_req_wdata  (mmio.req_wdata),
    .mmio_req_be     (mmio.req_be),
    .txreq_valid     (txreq.valid),
    .txreq_ready     (txreq.ready),
    .txreq_sop       (txreq.sop),
    .txreq_eop       (txreq.eop),
    .txreq_hdr       (txreq.hdr),
    .txreq_data      (txreq.data),
    .txreq_be        (txreq.be)
);
