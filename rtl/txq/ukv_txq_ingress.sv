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

  logic       [       2:0]            alloc_valid;
  logic       [       2:0]            free_any;
  logic       [       2:0][IDX_W-1:0] free_idx;

  logic       [       3:0]            request;
  logic       [       3:0]            grant;
  logic       [       1:0]            rr_q;
  logic       [       1:0]            grant_port;
  logic       [       3:0]            fire;
  logic                               wr_fire;
  logic                               commit_fire;

  logic                               body_q;
  logic       [SLOT_W-1:0]            body_slot_q;
  logic       [BEAT_W-1:0]            body_beat_q;
  tlp_hdr_t                           body_hdr_q;
  logic       [SLOT_W-1:0]            wr_slot;
  logic       [BEAT_W-1:0]            wr_beat;
  tlp_hdr_t                           wr_hdr;

  tlp_hdr_t                           sel_hdr;
  logic       [DATA_W-1:0]            sel_data;
  logic       [  BE_W-1:0]            sel_be;
  logic       [ IDX_W-1:0]            sel_idx;
  tlp_class_e                         sel_class;
  logic       [       2:0]            sel_word_idx;
  logic                               sel_payload;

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
  assign request[PORT_RD]   = in_valid[PORT_RD] && free_any[CLASS_NP];
  assign request[PORT_LOCK] = in_valid[PORT_LOCK] && free_any[CLASS_NP];
  assign request[PORT_WR]   = in_valid[PORT_WR] && wr_eop && (body_q || free_any[CLASS_P]);
  assign request[PORT_CPL]  = in_valid[PORT_CPL] && free_any[CLASS_CPL];

  // Grant one commit per cycle, round robin
  always_comb begin
    grant = '0;
    grant_port = rr_q;
    for (int offset = 3; offset >= 0; offset--) begin
      if (request[2'(rr_q+2'(offset))]) begin
        grant = '0;
        grant[2'(rr_q+2'(offset))] = 1'b1;
        grant_port = 2'(rr_q + 2'(offset));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (|(grant & in_valid)) begin
      rr_q <= 2'(grant_port + 2'd1);
    end
  end

  // Drive the readies
  always_comb begin
    in_ready = '0;
    if (rst_n) begin
      in_ready[PORT_RD]   = grant[PORT_RD];
      in_ready[PORT_LOCK] = grant[PORT_LOCK];
      in_ready[PORT_CPL]  = grant[PORT_CPL];
      in_ready[PORT_WR]   = wr_eop ? grant[PORT_WR] : (body_q || free_any[CLASS_P]);
    end
  end

  assign fire = in_valid & in_ready;
  assign wr_fire = fire[PORT_WR];
  assign commit_fire = fire[PORT_RD] || fire[PORT_LOCK] || fire[PORT_CPL] || (wr_fire && wr_eop);

  // Track the posted TLP being written
  assign wr_slot = body_q ? body_slot_q : free_idx[CLASS_P][SLOT_W-1:0];
  assign wr_beat = body_q ? body_beat_q : '0;
  assign wr_hdr = body_q ? body_hdr_q : in_hdr[PORT_WR];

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

  // Select the committing TLP
  always_comb begin
    sel_hdr = wr_hdr;
    sel_data = in_data[PORT_WR];
    sel_be = in_be[PORT_WR];
    sel_idx = IDX_W'(wr_slot);
    sel_class = CLASS_P;
    for (int port = 0; port < 4; port++) begin
      if (grant[port] && port != PORT_WR) begin
        sel_hdr = in_hdr[port];
        sel_data = in_data[port];
        sel_be = in_be[port];
        sel_class = (port == PORT_CPL) ? CLASS_CPL : CLASS_NP;
        sel_idx = free_idx[sel_class];
      end
    end
  end

  // Derive the data credit need and the short payload word
  assign sel_payload = (sel_hdr.ttype == TLP_MWR) || (sel_hdr.ttype == TLP_CAS) ||
      (sel_hdr.ttype == TLP_CPLD);
  assign sel_word_idx = (sel_class == CLASS_CPL) ? sel_hdr.lower_addr[5:3] : sel_hdr.addr[5:3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid <= 1'b0;
    end else begin
      commit_valid <= commit_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_fire) begin
      commit_idx <= sel_idx;
      commit_hdr <= sel_hdr;
      commit_hdr.ido <= sel_hdr.ido && IDO_EN;
      commit_ord_id <= (sel_class == CLASS_CPL) ? sel_hdr.cpl_id : sel_hdr.req_id;
      commit_dneed <= sel_payload ? DNEED_W'((11'(sel_hdr.len_dw) + 11'd3) >> 2) : '0;
      commit_beats <= (sel_class == CLASS_P) ? BEAT_W'(wr_beat + 1'b1) : BEAT_W'(1);
      commit_lane <= sel_hdr.addr[5:2];
      commit_word <= sel_data[{sel_word_idx, 6'd0}+:64];
      commit_word_be <= sel_be[{sel_word_idx, 3'd0}+:8];
      commit_word_idx <= sel_word_idx;
    end
  end

endmodule
