// Transmit queue ingress and commit

module ukv_txq_ingress
  import ukv_pkg::*;
#(
    parameter  bit          IDO_EN  = 1'b1,
    parameter  int unsigned NUM_P   = TXQ_POSTED,
    parameter  int unsigned NUM_NP  = TXQ_NONPOSTED,
    parameter  int unsigned NUM_CPL = TXQ_COMPLETION,
    localparam int unsigned ENTRIES = NUM_P + NUM_NP + NUM_CPL,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned SLOT_W  = $clog2(NUM_P),
    localparam int unsigned DNEED_W = 9,
    localparam int unsigned BEAT_W  = 3,
    localparam int unsigned LANE_W  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,

    // Writer ports: 0 rd, 1 lock, 2 wr, 3 cpl
    input  logic     [3:0]             in_valid,
    output logic     [3:0]             in_ready,
    input  logic                       wr_eop,
    input  tlp_hdr_t [3:0]             in_hdr,
    input  logic     [3:0][DATA_W-1:0] in_data,
    input  logic     [3:0][  BE_W-1:0] in_be,

    // Posted payload writes
    output logic              pbuf_we,
    output logic [SLOT_W-1:0] pbuf_slot,
    output logic [BEAT_W-1:0] pbuf_beat,
    output logic [DATA_W-1:0] pbuf_data,
    output logic [  BE_W-1:0] pbuf_be,

    // Entries given back by the sequencer, and discarded by the scheduler
    input logic             release_valid,
    input logic [IDX_W-1:0] release_idx,
    input logic             drop_valid,
    input logic [IDX_W-1:0] drop_idx,

    // Committed entry, one per cycle
    output logic                   commit_valid,
    output logic     [  IDX_W-1:0] commit_idx,
    output tlp_hdr_t               commit_hdr,
    output logic     [       15:0] commit_ord_id,
    output logic     [DNEED_W-1:0] commit_dneed,
    output logic     [ BEAT_W-1:0] commit_beats,
    output logic     [ LANE_W-1:0] commit_lane,
    output logic     [       63:0] commit_word,
    output logic     [        7:0] commit_word_be,
    output logic     [        2:0] commit_word_idx,
    output logic     [ENTRIES-1:0] busy
);

  localparam int unsigned PORT_RD = 0;
  localparam int unsigned PORT_LOCK = 1;
  localparam int unsigned PORT_WR = 2;
  localparam int unsigned PORT_CPL = 3;

  logic     [       2:0]            alloc_valid;
  logic     [       2:0]            free_any;
  logic     [       2:0][IDX_W-1:0] free_idx;

  logic     [       3:0]            request;
  logic     [       3:0]            blocked;
  logic     [       3:0]            grant;
  logic     [       3:0]            open;
  logic     [       3:0][      3:0] ahead_q;
  logic     [       3:0][      3:0] ahead_next;
  logic     [       3:0]            take;
  logic     [       3:0]            fire;
  logic                             wr_fire;
  logic                             commit_fire;

  logic                             body_q;
  logic     [SLOT_W-1:0]            body_slot_q;
  logic     [BEAT_W-1:0]            body_beat_q;
  tlp_hdr_t                         body_hdr_q;
  logic     [SLOT_W-1:0]            wr_slot;
  logic     [BEAT_W-1:0]            wr_beat;
  tlp_hdr_t                         wr_hdr;

  typedef struct packed {
    logic [IDX_W-1:0]   idx;
    tlp_hdr_t           hdr;
    logic [15:0]        ord_id;
    logic [DNEED_W-1:0] dneed;
    logic [BEAT_W-1:0]  beats;
    logic [LANE_W-1:0]  lane;
    logic [63:0]        word;
    logic [7:0]         word_be;
    logic [2:0]         word_idx;
  } commit_t;

  commit_t [3:0] offer;
  commit_t       sel;

  ukv_txq_pool #(
      .NUM_P  (NUM_P),
      .NUM_NP (NUM_NP),
      .NUM_CPL(NUM_CPL)
  ) u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .free_any     (free_any),
      .free_idx     (free_idx),
      .release_valid(release_valid),
      .release_idx  (release_idx),
      .drop_valid   (drop_valid),
      .drop_idx     (drop_idx),
      .busy         (busy)
  );

  // Ask for a commit slot on the last beat of a TLP
  assign open[PORT_RD]      = free_any[CLASS_NP];
  assign open[PORT_LOCK]    = free_any[CLASS_NP];
  assign open[PORT_WR]      = body_q || free_any[CLASS_P];
  assign open[PORT_CPL]     = free_any[CLASS_CPL];

  assign request[PORT_RD]   = in_valid[PORT_RD] && open[PORT_RD];
  assign request[PORT_LOCK] = in_valid[PORT_LOCK] && open[PORT_LOCK];
  assign request[PORT_WR]   = in_valid[PORT_WR] && wr_eop && open[PORT_WR];
  assign request[PORT_CPL]  = in_valid[PORT_CPL] && open[PORT_CPL];

  // Grant one commit per cycle, round robin. The round-robin order is kept decoded in ahead_q,
  // so that a ready waits only on a gate or two behind the valids of the other writers.
  always_comb begin
    for (int port = 0; port < 4; port++) begin
      blocked[port] = 1'b0;
      for (int other = 0; other < 4; other++) begin
        if (other != port && ahead_q[port][other] && request[other]) begin
          blocked[port] = 1'b1;
        end
      end
    end
  end

  assign grant = request & ~blocked;

  // Drive the readies
  assign take[PORT_RD] = open[PORT_RD] && !blocked[PORT_RD];
  assign take[PORT_LOCK] = open[PORT_LOCK] && !blocked[PORT_LOCK];
  assign take[PORT_CPL] = open[PORT_CPL] && !blocked[PORT_CPL];
  assign take[PORT_WR] = open[PORT_WR] && (!wr_eop || !blocked[PORT_WR]);
  assign in_ready = port_rst_n ? take : '0;

  assign fire = in_valid & take;
  assign wr_fire = fire[PORT_WR];
  assign commit_fire = fire[PORT_RD] || fire[PORT_LOCK] || fire[PORT_CPL] || (wr_fire && wr_eop);

  // Keep the order of the next cycle decoded. After a grant the order starts at the next writer.
  always_comb begin
    ahead_next = '0;
    for (int port = 0; port < 4; port++) begin
      for (int other = 0; other < 4; other++) begin
        for (int granted = 0; granted < 4; granted++) begin
          if (grant[granted] && 2'(other - granted - 1) < 2'(port - granted - 1)) begin
            ahead_next[port][other] = 1'b1;
          end
        end
        if (!(|grant)) begin
          ahead_next[port][other] = ahead_q[port][other];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < 4; port++) begin
        for (int other = 0; other < 4; other++) begin
          ahead_q[port][other] <= other < port;
        end
      end
    end else begin
      ahead_q <= ahead_next;
    end
  end

  // Track the posted TLP being written
  assign wr_slot = body_q ? body_slot_q : free_idx[CLASS_P][SLOT_W-1:0];
  assign wr_beat = body_q ? body_beat_q : '0;
  assign wr_hdr  = body_q ? body_hdr_q : in_hdr[PORT_WR];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      body_q <= 1'b0;
      body_slot_q <= '0;
      body_beat_q <= '0;
    end else if (wr_fire) begin
      body_q <= !wr_eop;
      body_slot_q <= wr_slot;
      body_beat_q <= wr_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fire && !body_q) begin
      body_hdr_q <= in_hdr[PORT_WR];
    end
  end

  assign pbuf_we = wr_fire;
  assign pbuf_slot = wr_slot;
  assign pbuf_beat = wr_beat;
  assign pbuf_data = in_data[PORT_WR];
  assign pbuf_be = in_be[PORT_WR];

  // Take entries from the pool
  assign alloc_valid[CLASS_P] = wr_fire && !body_q;
  assign alloc_valid[CLASS_NP] = fire[PORT_RD] || fire[PORT_LOCK];
  assign alloc_valid[CLASS_CPL] = fire[PORT_CPL];

  // Prepare the commit of every writer before the grant, so that the grant only selects
  for (genvar port = 0; port < 4; port++) begin : g_offer
    localparam tlp_class_e CLS = (port == PORT_WR) ? CLASS_P :
        (port == PORT_CPL) ? CLASS_CPL : CLASS_NP;

    tlp_hdr_t hdr;
    logic     payload;

    assign hdr = (port == PORT_WR) ? wr_hdr : in_hdr[port];
    assign payload = (hdr.ttype == TLP_MWR) || (hdr.ttype == TLP_CAS) || (hdr.ttype == TLP_CPLD);

    always_comb begin
      offer[port].idx = (port == PORT_WR) ? IDX_W'(wr_slot) : free_idx[CLS];
      offer[port].hdr = hdr;
      offer[port].hdr.ido = hdr.ido && IDO_EN;
      offer[port].ord_id = (CLS == CLASS_CPL) ? hdr.cpl_id : hdr.req_id;
      offer[port].dneed = payload ? DNEED_W'((11'(hdr.len_dw) + 11'd3) >> 2) : '0;
      offer[port].beats = (port == PORT_WR) ? BEAT_W'(wr_beat + 1'b1) : BEAT_W'(1);
      offer[port].lane = hdr.addr[5:2];
      offer[port].word_idx = (CLS == CLASS_CPL) ? hdr.lower_addr[5:3] : hdr.addr[5:3];
      offer[port].word = in_data[port][{offer[port].word_idx, 6'd0}+:64];
      offer[port].word_be = in_be[port][{offer[port].word_idx, 3'd0}+:8];
    end
  end

  // Select the committing TLP, the grant is one-hot
  always_comb begin
    sel = '0;
    for (int port = 0; port < 4; port++) begin
      sel = sel | (grant[port] ? offer[port] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid <= 1'b0;
    end else begin
      commit_valid <= commit_fire;
    end
  end

  // Load the commit fields in every cycle, they are read only with commit_valid. An enable
  // would put commit_fire and its fan-out behind the grant.
  always_ff @(posedge clk) begin
    commit_idx      <= sel.idx;
    commit_hdr      <= sel.hdr;
    commit_ord_id   <= sel.ord_id;
    commit_dneed    <= sel.dneed;
    commit_beats    <= sel.beats;
    commit_lane     <= sel.lane;
    commit_word     <= sel.word;
    commit_word_be  <= sel.word_be;
    commit_word_idx <= sel.word_idx;
  end

endmodule
