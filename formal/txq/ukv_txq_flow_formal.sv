// Transmit queue delivery and progress formal harness

module ukv_txq_flow_formal
  import ukv_pkg::*;
#(
    parameter  bit          IDO_EN    = 1'b1,
    parameter  int unsigned NUM_P     = 2,
    parameter  int unsigned NUM_NP    = 1,
    parameter  int unsigned NUM_CPL   = 1,
    parameter  bit          DELIVERY  = 1'b1,
    parameter  int unsigned PROGRESS  = 16,
    localparam int unsigned ENTRIES   = NUM_P + NUM_NP + NUM_CPL,
    localparam int unsigned IDX_W     = $clog2(ENTRIES),
    localparam int unsigned DNEED_W   = 9,
    localparam int unsigned HCNT_W    = 4,
    localparam int unsigned DCNT_W    = 5,
    localparam int unsigned BAL_W     = 8,
    localparam int unsigned BEAT_W    = 3,
    localparam int unsigned COUNT_W   = $clog2(PROGRESS + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [      3:0]      in_valid,
    input logic                  wr_eop,
    input logic [      3:0][2:0] in_type,
    input logic [      3:0][1:0] in_len,
    input logic [      3:0]      in_ro,
    input logic [      3:0]      in_ido,
    input logic [      3:0]      in_id,
    input logic [      3:0]      in_mark,
    input logic [      2:0][0:0] in_inc_h,
    input logic [      2:0][1:0] in_inc_d,
    input logic                  out_ready,
    input logic [ENTRIES-1:0]    entry_cancel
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

  function automatic logic [DNEED_W-1:0] data_need(input tlp_hdr_t hdr);
    if (hdr.ttype == TLP_MWR || hdr.ttype == TLP_CAS || hdr.ttype == TLP_CPLD) begin
      return DNEED_W'((11'(hdr.len_dw) + 11'd3) >> 2);
    end
    return '0;
  endfunction

  // Narrow the free header fields, tag bit 9 marks the watched TLP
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
      in_hdr[port].tag = {in_mark[port], 9'd0};
    end
    for (int cls = 0; cls < 3; cls++) begin
      inc_h[cls] = CRED_H_W'(in_inc_h[cls]);
      inc_d[cls] = CRED_D_W'(in_inc_d[cls]);
    end
  end

  // Design under proof: ingress, scheduler and sequencer wired as in the transmit queue
  logic     [        3:0] in_ready;
  logic                   commit_valid;
  logic     [  IDX_W-1:0] commit_idx;
  tlp_hdr_t               commit_hdr;
  logic     [       15:0] commit_ord_id;
  logic     [DNEED_W-1:0] commit_dneed;
  logic     [ BEAT_W-1:0] commit_beats;
  logic     [        3:0] commit_lane;
  logic     [       63:0] commit_word;
  logic     [        7:0] commit_word_be;
  logic     [        2:0] commit_word_idx;
  logic     [ENTRIES-1:0] busy;
  logic                   seq_ready;
  logic                   pick_valid;
  logic                   pick_discard;
  logic                   pick_send;
  logic     [  IDX_W-1:0] pick_idx;
  logic                   drop_valid;
  logic     [  IDX_W-1:0] drop_idx;
  logic     [ENTRIES-1:0] waiting;
  logic                   release_valid;
  logic     [  IDX_W-1:0] release_idx;
  logic                   out_valid;
  logic                   out_sop;
  logic                   out_eop;
  tlp_hdr_t               out_hdr;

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
      .commit_beats   (commit_beats),
      .commit_lane    (commit_lane),
      .commit_word    (commit_word),
      .commit_word_be (commit_word_be),
      .commit_word_idx(commit_word_idx),
      .busy           (busy)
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
      .picked_valid (),
      .picked_idx   (),
      .count_h      (),
      .count_d      (),
      .take_h       (),
      .take_d       (),
      .inc_h_q      (),
      .inc_d_q      ()
  );

  // The payload buffer holds only data, so the sequencer reads zeros
  ukv_txq_seq #(
      .NUM_P  (NUM_P),
      .NUM_NP (NUM_NP),
      .NUM_CPL(NUM_CPL)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_rst_n     (rst_n),
      .commit_valid   (commit_valid),
      .commit_idx     (commit_idx),
      .commit_hdr     (commit_hdr),
      .commit_beats   (commit_beats),
      .commit_lane    (commit_lane),
      .commit_word    (commit_word),
      .commit_word_be (commit_word_be),
      .commit_word_idx(commit_word_idx),
      .pick_valid     (pick_send),
      .pick_idx       (pick_idx),
      .seq_ready      (seq_ready),
      .pbuf_re        (),
      .pbuf_slot      (),
      .pbuf_beat      (),
      .pbuf_rdata     ('0),
      .pbuf_rbe       ('0),
      .release_valid  (release_valid),
      .release_idx    (release_idx),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_sop        (out_sop),
      .out_eop        (out_eop),
      .out_hdr        (out_hdr),
      .out_data       (),
      .out_be         ()
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Accepted TLP as the writers see it, on its last beat
  logic     [       3:0] in_fire;
  logic                  wr_body;
  logic     [BEAT_W-1:0] wr_beats;
  tlp_hdr_t              wr_hdr;
  logic                  accept;
  tlp_hdr_t              accept_hdr;
  logic     [       1:0] accept_port;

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
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_body  <= 1'b0;
      wr_beats <= '0;
    end else if (in_fire[PORT_WR]) begin
      wr_body  <= !wr_eop;
      wr_beats <= wr_eop ? '0 : wr_beats + 1'b1;
      if (!wr_body) begin
        wr_hdr <= in_hdr[PORT_WR];
      end
    end
  end

  // Follow the watched TLP from acceptance to its first beat on the link, or to its discard
  logic             out_fire;
  logic             watch_accept;
  logic             watch_commit;
  logic             watch_start;
  logic             watch_discard;
  logic             watch_accepted;
  logic             watch_committed;
  logic             watch_left;
  logic             watch_dropped;
  logic             watch_waiting;
  logic [IDX_W-1:0] watch_idx;

  assign out_fire = out_valid && out_ready;
  assign watch_accept = accept && accept_hdr.tag[9];
  assign watch_commit = commit_valid && commit_hdr.tag[9];
  assign watch_start = out_fire && out_sop && out_hdr.tag[9];
  assign watch_discard = pick_discard && watch_waiting && pick_idx == watch_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_accepted  <= 1'b0;
      watch_committed <= 1'b0;
      watch_left      <= 1'b0;
      watch_dropped   <= 1'b0;
      watch_waiting   <= 1'b0;
      watch_idx       <= '0;
    end else begin
      if (watch_accept) begin
        watch_accepted <= 1'b1;
      end
      if (watch_commit) begin
        watch_committed <= 1'b1;
        watch_waiting <= 1'b1;
        watch_idx <= commit_idx;
      end else if (pick_valid && pick_idx == watch_idx) begin
        watch_waiting <= 1'b0;
      end
      if (watch_start) begin
        watch_left <= 1'b1;
      end
      if (watch_discard) begin
        watch_dropped <= 1'b1;
      end
    end
  end

  // Shadow of the waiting entries and the entries committed before the watched one
  logic [ENTRIES-1:0] shadow_waiting;
  logic [ENTRIES-1:0] pick_vec;
  logic [ENTRIES-1:0] commit_vec;
  logic [ENTRIES-1:0] watch_older;
  logic [DNEED_W-1:0] need         [ENTRIES];

  assign pick_vec   = pick_valid ? (ENTRIES'(1) << pick_idx) : '0;
  assign commit_vec = commit_valid ? (ENTRIES'(1) << commit_idx) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_waiting <= '0;
      watch_older    <= '0;
    end else begin
      shadow_waiting <= (shadow_waiting & ~pick_vec) | commit_vec;
      watch_older    <= watch_older & ~pick_vec;
      if (watch_commit) begin
        watch_older <= shadow_waiting & ~pick_vec;
      end
      if (commit_valid) begin
        need[commit_idx] <= commit_dneed;
      end
    end
  end

  // Credits the link core has granted and the queue has not yet spent
  logic [2:0][BAL_W-1:0] bal_h;
  logic [2:0][BAL_W-1:0] bal_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bal_h <= '0;
      bal_d <= '0;
    end else begin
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

  // Count the cycles the watched TLP waits as the oldest one, with its credits and a ready link
  logic               watch_oldest;
  logic               watch_credit;
  logic               watch_due;
  logic [COUNT_W-1:0] watch_wait;

  assign watch_oldest = watch_committed && !watch_left && !watch_dropped &&
      (watch_older & shadow_waiting) == '0;
  assign watch_credit = !shadow_waiting[watch_idx] ||
      (bal_h[class_of(watch_idx)] != '0 && bal_d[class_of(watch_idx)] >= BAL_W'(need[watch_idx]));
  assign watch_due = watch_oldest && watch_credit && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_wait <= '0;
    end else if (!watch_due || watch_start || watch_discard) begin
      watch_wait <= '0;
    end else if (watch_wait != COUNT_W'(PROGRESS)) begin
      watch_wait <= watch_wait + 1'b1;
    end
  end

  // Queue empty: no entry held, no beat in the read stage or on the link
  logic drained;

  assign drained = busy == '0 && !u_seq.read_q && !out_valid;

  // Environment: the link core holds a bounded credit pool, a posted TLP has at most five
  // beats, and only one accepted TLP carries the mark
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    for (int cls = 0; cls < 3; cls++) begin
      assume ({1'b0, bal_h[cls]} + (BAL_W + 1)'(inc_h[cls]) < (BAL_W + 1)'(1 << (HCNT_W - 1)));
      assume ({1'b0, bal_d[cls]} + (BAL_W + 1)'(inc_d[cls]) < (BAL_W + 1)'(1 << (DCNT_W - 1)));
    end
    if (in_valid[PORT_WR] && wr_body) begin
      assume (wr_beats < BEAT_W'(5));
    end
    if (watch_accept) begin
      assume (!watch_accepted);
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      if (DELIVERY) begin
        // The watched TLP is committed once, after it was accepted
        if (watch_commit) begin
          assert (watch_accepted && !watch_committed);
        end

        // It starts on the link once, after it was committed, unless it was discarded
        if (watch_start) begin
          assert (watch_committed && !watch_left && !watch_dropped);
        end
        if (watch_discard) begin
          assert (!watch_left);
        end

        // It is not lost: once the queue has drained it has left or was discarded
        if (drained && watch_accepted) begin
          assert (watch_left || watch_dropped);
        end
      end else begin
        // As the oldest waiting TLP with credits and a ready link it starts within the bound
        assert (watch_wait != COUNT_W'(PROGRESS));
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (watch_start && class_of(watch_idx) == CLASS_P && out_hdr.ttype == TLP_MWR &&
             !out_eop);
      cover (watch_start && watch_older != '0);
      cover (watch_discard && (watch_older & shadow_waiting) != '0);
    end
  end

endmodule
