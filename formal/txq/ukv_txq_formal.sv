// Transmit queue formal harness

module ukv_txq_formal
  import ukv_pkg::*;
#(
    parameter  bit          IDO_EN  = 1'b1,
    parameter  int unsigned NUM_P   = 2,
    parameter  int unsigned NUM_NP  = 1,
    parameter  int unsigned NUM_CPL = 1,
    localparam int unsigned ENTRIES = NUM_P + NUM_NP + NUM_CPL,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned DNEED_W = 9,
    localparam int unsigned HCNT_W  = 4,
    localparam int unsigned DCNT_W  = 5,
    localparam int unsigned BAL_W   = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [        3:0]      in_valid,
    input logic                    wr_eop,
    input logic [        3:0][2:0] in_type,
    input logic [        3:0][1:0] in_len,
    input logic [        3:0]      in_ro,
    input logic [        3:0]      in_ido,
    input logic [        3:0]      in_id,
    input logic [        2:0][0:0] in_inc_h,
    input logic [        2:0][1:0] in_inc_d,
    input logic                    seq_ready,
    input logic                    release_valid,
    input logic [  IDX_W-1:0]      release_idx,
    input logic [ENTRIES-1:0]      entry_cancel
);

  localparam int unsigned PORT_WR = 2;

  function automatic tlp_class_e class_of(input logic [IDX_W-1:0] idx);
    if (idx < IDX_W'(NUM_P)) begin
      return CLASS_P;
    end else if (idx < IDX_W'(NUM_P + NUM_NP)) begin
      return CLASS_NP;
    end
    return CLASS_CPL;
  endfunction

  function automatic tlp_class_e port_class(input logic [1:0] port);
    case (port)
      2'd0, 2'd1: return CLASS_NP;
      2'd2: return CLASS_P;
      default: return CLASS_CPL;
    endcase
  endfunction

  function automatic logic [DNEED_W-1:0] data_need(input tlp_hdr_t hdr);
    if (hdr.ttype == TLP_MWR || hdr.ttype == TLP_CAS || hdr.ttype == TLP_CPLD) begin
      return DNEED_W'((11'(hdr.len_dw) + 11'd3) >> 2);
    end
    return '0;
  endfunction

  // Narrow the free header fields to those that steer ordering and credits
  tlp_hdr_t [3:0] in_hdr;
  logic [2:0][CRED_H_W-1:0] inc_h;
  logic [2:0][CRED_D_W-1:0] inc_d;

  always_comb begin
    for (int port = 0; port < 4; port++) begin
      in_hdr[port] = '0;
      in_hdr[port].ttype = tlp_type_e'(in_type[port]);
      in_hdr[port].len_dw = 10'(in_len[port]);
      in_hdr[port].ro = in_ro[port];
      in_hdr[port].ido = in_ido[port];
      in_hdr[port].req_id = 16'(in_id[port]) + 16'h0100;
      in_hdr[port].cpl_id = 16'h0100;
    end
    for (int cls = 0; cls < 3; cls++) begin
      inc_h[cls] = CRED_H_W'(in_inc_h[cls]);
      inc_d[cls] = CRED_D_W'(in_inc_d[cls]);
    end
  end

  // Design under proof: ingress, pool and scheduler
  logic     [        3:0] in_ready;
  logic                   commit_valid;
  logic     [  IDX_W-1:0] commit_idx;
  tlp_hdr_t               commit_hdr;
  logic     [       15:0] commit_ord_id;
  logic     [DNEED_W-1:0] commit_dneed;
  logic                   pick_valid;
  logic                   pick_discard;
  logic                   pick_send;
  logic     [  IDX_W-1:0] pick_idx;
  logic                   drop_valid;
  logic     [  IDX_W-1:0] drop_idx;
  logic     [ENTRIES-1:0] waiting;
  logic                   picked_valid;
  logic     [  IDX_W-1:0] picked_idx;

  ukv_txq_ingress #(
      .IDO_EN (IDO_EN),
      .NUM_P  (NUM_P),
      .NUM_NP (NUM_NP),
      .NUM_CPL(NUM_CPL)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_rst_n     (rst_n),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .wr_eop         (wr_eop),
      .in_hdr         (in_hdr),
      .in_data        ('0),
      .in_be          ('0),
      .pbuf_we        (),
      .pbuf_slot      (),
      .pbuf_beat      (),
      .pbuf_data      (),
      .pbuf_be        (),
      .release_valid  (release_valid),
      .release_idx    (release_idx),
      .drop_valid     (drop_valid),
      .drop_idx       (drop_idx),
      .commit_valid   (commit_valid),
      .commit_idx     (commit_idx),
      .commit_hdr     (commit_hdr),
      .commit_ord_id  (commit_ord_id),
      .commit_dneed   (commit_dneed),
      .commit_beats   (),
      .commit_lane    (),
      .commit_word    (),
      .commit_word_be (),
      .commit_word_idx(),
      .busy           ()
  );

  ukv_txq_sched #(
      .IDO_EN (IDO_EN),
      .NUM_P  (NUM_P),
      .NUM_NP (NUM_NP),
      .NUM_CPL(NUM_CPL),
      .HCNT_W (HCNT_W),
      .DCNT_W (DCNT_W)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .inc_rst_n    (rst_n),
      .commit_valid (commit_valid),
      .commit_idx   (commit_idx),
      .commit_ro    (commit_hdr.ro),
      .commit_ido   (commit_hdr.ido),
      .commit_ord_id(commit_ord_id),
      .commit_dneed (commit_dneed),
      .inc_h        (inc_h),
      .inc_d        (inc_d),
      .entry_cancel (entry_cancel),
      .seq_ready    (seq_ready),
      .pick_valid   (pick_valid),
      .pick_discard (pick_discard),
      .pick_send    (pick_send),
      .pick_idx     (pick_idx),
      .drop_valid   (drop_valid),
      .drop_idx     (drop_idx),
      .waiting      (waiting),
      .picked_valid (picked_valid),
      .picked_idx   (picked_idx),
      .count_h      (),
      .count_d      (),
      .take_h       (),
      .take_d       (),
      .inc_h_q      (),
      .inc_d_q      ()
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Shadow of the accepted TLP
  logic     [3:0] in_fire;
  logic           wr_body;
  tlp_hdr_t       wr_hdr;
  logic           accept;
  tlp_hdr_t       accept_hdr;
  logic     [1:0] accept_port;
  logic           accept_q;
  tlp_hdr_t       accept_hdr_q;
  logic     [1:0] accept_port_q;

  assign in_fire = in_valid & in_ready;

  always_comb begin
    accept = 1'b0;
    accept_hdr = in_hdr[0];
    accept_port = '0;
    for (int port = 0; port < 4; port++) begin
      if (in_fire[port] && (port != PORT_WR || wr_eop)) begin
        accept = 1'b1;
        accept_port = 2'(port);
        accept_hdr = (port == PORT_WR && wr_body) ? wr_hdr : in_hdr[port];
      end
    end
    accept_hdr.ido = accept_hdr.ido && IDO_EN;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_body  <= 1'b0;
      accept_q <= 1'b0;
    end else begin
      if (in_fire[PORT_WR]) begin
        wr_body <= !wr_eop;
        if (!wr_body) begin
          wr_hdr <= in_hdr[PORT_WR];
        end
      end
      accept_q <= accept;
      accept_hdr_q <= accept_hdr;
      accept_port_q <= accept_port;
    end
  end

  // Shadow entries: in use, waiting, handed to the sequencer, must-wait sets and credit needs
  logic [ENTRIES-1:0]            live;
  logic [ENTRIES-1:0]            shadow_waiting;
  logic [ENTRIES-1:0]            handed;
  logic [ENTRIES-1:0]            cancel_q;
  logic [ENTRIES-1:0]            drop_vec;
  logic [ENTRIES-1:0]            block          [ENTRIES];
  logic [       15:0]            order_id       [ENTRIES];
  logic [DNEED_W-1:0]            need           [ENTRIES];
  logic [ENTRIES-1:0]            pick_vec;
  logic [ENTRIES-1:0]            commit_vec;
  logic [ENTRIES-1:0]            release_vec;
  logic [ENTRIES-1:0]            picked_vec;
  logic [ENTRIES-1:0]            new_block;
  logic [       15:0]            accept_id;
  logic [        2:0][BAL_W-1:0] bal_h;
  logic [        2:0][BAL_W-1:0] bal_d;

  assign pick_vec = pick_valid ? (ENTRIES'(1) << pick_idx) : '0;
  assign commit_vec = commit_valid ? (ENTRIES'(1) << commit_idx) : '0;
  assign release_vec = release_valid ? (ENTRIES'(1) << release_idx) : '0;
  assign picked_vec = picked_valid ? (ENTRIES'(1) << picked_idx) : '0;
  assign drop_vec = drop_valid ? (ENTRIES'(1) << drop_idx) : '0;
  assign accept_id = (port_class(
      accept_port_q
  ) == CLASS_CPL) ? accept_hdr_q.cpl_id : accept_hdr_q.req_id;

  always_comb begin
    for (int older = 0; older < ENTRIES; older++) begin
      new_block[older] = shadow_waiting[older] && !pick_vec[older] && ord_must_wait(
        port_class(
          accept_port_q
        ),
        accept_hdr_q.ro,
        accept_hdr_q.ido,
        accept_id,
        class_of(
          IDX_W'(older)
        ),
        order_id[older]
      );
    end
  end

  always_ff @(posedge clk) begin
    cancel_q <= entry_cancel;
    if (!rst_n) begin
      live <= '0;
      shadow_waiting <= '0;
      handed <= '0;
      bal_h <= '0;
      bal_d <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        block[entry] <= '0;
      end
    end else begin
      live <= (live & ~release_vec & ~drop_vec) | commit_vec;
      shadow_waiting <= (shadow_waiting & ~pick_vec) | commit_vec;
      handed <= (handed & ~release_vec) | (pick_send ? pick_vec : '0);
      for (int entry = 0; entry < ENTRIES; entry++) begin
        block[entry] <= block[entry] & ~pick_vec;
      end
      if (commit_valid) begin
        block[commit_idx] <= new_block;
        order_id[commit_idx] <= accept_id;
        need[commit_idx] <= data_need(accept_hdr_q);
      end
      for (int cls = 0; cls < 3; cls++) begin
        bal_h[cls] <= bal_h[cls] + BAL_W'(inc_h[cls]) - ((pick_send && class_of(
            pick_idx
        ) == tlp_class_e'(cls)) ? BAL_W'(1) : BAL_W'(0));
        bal_d[cls] <= bal_d[cls] + BAL_W'(inc_d[cls]) - ((pick_send && class_of(
            pick_idx
        ) == tlp_class_e'(cls)) ? BAL_W'(need[pick_idx]) : BAL_W'(0));
      end
    end
  end

  // Environment: the link core never holds more than a bounded pool, the
  // sequencer gives back only entries it has taken, and any entry may be cancelled
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    for (int cls = 0; cls < 3; cls++) begin
      assume ({1'b0, bal_h[cls]} + (BAL_W + 1)'(inc_h[cls]) < (BAL_W + 1)'(1 << (HCNT_W - 1)));
      assume ({1'b0, bal_d[cls]} + (BAL_W + 1)'(inc_d[cls]) < (BAL_W + 1)'(1 << (DCNT_W - 1)));
    end
    if (release_valid) begin
      assume (handed[release_idx] && !picked_vec[release_idx]);
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      // No entry is sent before an older entry it must not pass
      if (pick_send) begin
        assert ((block[pick_idx] & shadow_waiting) == '0);
      end

      // Only a cancelled entry is discarded, it is never sent, and its entry goes back once
      assert (pick_valid == (pick_send || pick_discard));
      if (pick_discard) begin
        assert (cancel_q[pick_idx]);
      end
      if (pick_send) begin
        assert (!cancel_q[pick_idx]);
      end
      if (drop_valid) begin
        assert (live[drop_idx] && !shadow_waiting[drop_idx] && !handed[drop_idx]);
        assert (!(release_valid && release_idx == drop_idx));
      end

      // Nothing duplicated: only a waiting entry is picked, only a free one is filled
      if (pick_valid) begin
        assert (shadow_waiting[pick_idx]);
      end
      if (commit_valid) begin
        assert (!live[commit_idx]);
      end

      // Nothing lost: every accepted TLP is committed once, into its partition, unchanged
      assert (commit_valid == accept_q);
      if (commit_valid) begin
        assert (class_of(commit_idx) == port_class(accept_port_q));
        assert (commit_hdr == accept_hdr_q);
        assert (commit_dneed == data_need(accept_hdr_q));
        assert (commit_ord_id == accept_id);
      end
      assert (waiting == (shadow_waiting | picked_vec));

      // Credits cover every send
      if (pick_send) begin
        assert (bal_h[class_of(pick_idx)] != '0);
        assert (bal_d[class_of(pick_idx)] >= BAL_W'(need[pick_idx]));
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (pick_valid && class_of(pick_idx) == CLASS_P && (shadow_waiting & ~pick_vec) != '0);
      cover (pick_discard && (block[pick_idx] & shadow_waiting) != '0);
    end
  end

endmodule
