// Transmit queue output sequencer

module ukv_txq_seq
  import ukv_pkg::*;
#(
    parameter  int unsigned NUM_P      = TXQ_POSTED,
    parameter  int unsigned NUM_NP     = TXQ_NONPOSTED,
    parameter  int unsigned NUM_CPL    = TXQ_COMPLETION,
    localparam int unsigned ENTRIES    = NUM_P + NUM_NP + NUM_CPL,
    localparam int unsigned IDX_W      = $clog2(ENTRIES),
    localparam int unsigned SLOT_W     = $clog2(NUM_P),
    localparam int unsigned BEAT_W     = 3,
    localparam int unsigned LANE_W     = 4,
    localparam int unsigned FIFO_DEPTH = 4,
    localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic port_rst_n,

    // Committed entry
    input logic                  commit_valid,
    input logic     [ IDX_W-1:0] commit_idx,
    input tlp_hdr_t              commit_hdr,
    input logic     [BEAT_W-1:0] commit_beats,
    input logic     [LANE_W-1:0] commit_lane,
    input logic     [      63:0] commit_word,
    input logic     [       7:0] commit_word_be,
    input logic     [       2:0] commit_word_idx,

    // Pick from the scheduler
    input  logic             pick_valid,
    input  logic [IDX_W-1:0] pick_idx,
    output logic             seq_ready,

    // Posted payload reads
    output logic              pbuf_re,
    output logic [SLOT_W-1:0] pbuf_slot,
    output logic [       1:0] pbuf_beat,
    input  logic [DATA_W-1:0] pbuf_rdata,
    input  logic [  BE_W-1:0] pbuf_rbe,

    // Entry given back once its last beat is read
    output logic             release_valid,
    output logic [IDX_W-1:0] release_idx,

    // PCIe transmit stream
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic                  out_sop,
    output logic                  out_eop,
    output tlp_hdr_t              out_hdr,
    output logic     [DATA_W-1:0] out_data,
    output logic     [  BE_W-1:0] out_be
);

  localparam int unsigned STORE_W = TLP_HDR_W + 64 + 8 + 3;

  typedef struct packed {
    tlp_hdr_t          hdr;
    logic              sop;
    logic              eop;
    logic [DATA_W-1:0] data;
    logic [BE_W-1:0]   be;
  } beat_t;

  // Entry header store and posted beat counts
  logic     [   STORE_W-1:0] store_rdata;
  tlp_hdr_t                  store_hdr;
  logic     [          63:0] store_word;
  logic     [           7:0] store_word_be;
  logic     [           2:0] store_word_idx;
  logic     [    BEAT_W-1:0] beats_q         [     NUM_P];
  logic     [    LANE_W-1:0] lane_q          [     NUM_P];

  // TLP being read out
  logic                      cur_q;
  logic     [     IDX_W-1:0] cur_idx_q;
  logic                      cur_posted_q;
  logic     [    BEAT_W-1:0] cur_last_q;
  logic     [    BEAT_W-1:0] cur_beat_q;
  logic                      cur_at_last_q;
  logic                      cur_split_q;
  logic     [    LANE_W-1:0] cur_lane_q;
  logic                      issue;
  logic                      issue_last;
  logic                      pick_posted;

  // Read stage
  logic                      read_q;
  logic                      read_sop_q;
  logic                      read_eop_q;
  logic                      read_posted_q;
  logic                      read_cut_low_q;
  logic                      read_cut_high_q;
  logic     [    LANE_W-1:0] read_lane_q;
  tlp_hdr_t                  hdr_hold_q;
  logic     [      BE_W-1:0] lane_mask;
  beat_t                     push_beat;

  // Output queue
  beat_t                     fifo_q          [FIFO_DEPTH];
  logic     [FIFO_PTR_W-1:0] wr_ptr_q;
  logic     [FIFO_PTR_W-1:0] rd_ptr_q;
  logic     [  FIFO_PTR_W:0] count_q;
  logic                      pop;

  ukv_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(STORE_W)
  ) u_store (
      .clk  (clk),
      .we   (commit_valid),
      .waddr(commit_idx),
      .wdata({commit_hdr, commit_word, commit_word_be, commit_word_idx}),
      .re   (issue && cur_beat_q == '0),
      .raddr(cur_idx_q),
      .rdata(store_rdata)
  );

  assign {store_hdr, store_word, store_word_be, store_word_idx} = store_rdata;

  for (genvar slot = 0; slot < NUM_P; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (commit_valid && commit_idx == IDX_W'(slot)) begin
        beats_q[slot] <= commit_beats;
        lane_q[slot]  <= commit_lane;
      end
    end
  end

  // Issue one beat read per cycle while the queue has room
  assign issue = cur_q && ({1'b0, count_q} + (FIFO_PTR_W + 2)'(read_q)) < (FIFO_PTR_W + 2)'(FIFO_DEPTH);
  assign issue_last = issue && cur_at_last_q;
  assign seq_ready = !cur_q || issue_last;
  assign pick_posted = pick_idx < IDX_W'(NUM_P);

  // Flag the last beat a cycle ahead. This keeps the beat compare off the
  // scheduler's pick and credit paths, which seq_ready feeds.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_q <= 1'b0;
      cur_idx_q <= '0;
      cur_posted_q <= 1'b0;
      cur_last_q <= '0;
      cur_beat_q <= '0;
      cur_at_last_q <= 1'b1;
      cur_split_q <= 1'b0;
      cur_lane_q <= '0;
    end else if (pick_valid) begin
      cur_q <= 1'b1;
      cur_idx_q <= pick_idx;
      cur_posted_q <= pick_posted;
      cur_last_q <= pick_posted ? beats_q[pick_idx[SLOT_W-1:0]] - 1'b1 : '0;
      cur_beat_q <= '0;
      cur_at_last_q <= !pick_posted || beats_q[pick_idx[SLOT_W-1:0]] == BEAT_W'(1);
      cur_split_q <= pick_posted && beats_q[pick_idx[SLOT_W-1:0]] == BEAT_W'(5);
      cur_lane_q <= lane_q[pick_idx[SLOT_W-1:0]];
    end else if (issue_last) begin
      cur_q <= 1'b0;
    end else if (issue) begin
      cur_beat_q <= cur_beat_q + 1'b1;
      cur_at_last_q <= BEAT_W'(cur_beat_q + 1'b1) == cur_last_q;
    end
  end

  assign pbuf_re = issue && cur_posted_q;
  assign pbuf_slot = cur_idx_q[SLOT_W-1:0];
  assign pbuf_beat = cur_beat_q[1:0];
  assign release_valid = issue_last;
  assign release_idx = cur_idx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_sop_q <= cur_beat_q == '0;
      read_eop_q <= cur_at_last_q;
      read_posted_q <= cur_posted_q;
      read_cut_low_q <= cur_split_q && cur_beat_q == '0;
      read_cut_high_q <= cur_split_q && cur_beat_q == BEAT_W'(4);
      read_lane_q <= cur_lane_q;
    end
  end

  // Split line 0 between the first and the fifth beat
  assign lane_mask = ~((BE_W'(1) << {read_lane_q, 2'b00}) - BE_W'(1));

  always_ff @(posedge clk) begin
    if (read_q && read_sop_q) begin
      hdr_hold_q <= store_hdr;
    end
  end

  always_comb begin
    push_beat.hdr = read_sop_q ? store_hdr : hdr_hold_q;
    push_beat.sop = read_sop_q;
    push_beat.eop = read_eop_q;
    if (read_posted_q) begin
      push_beat.data = pbuf_rdata;
      push_beat.be   = pbuf_rbe;
      if (read_cut_low_q) begin
        push_beat.be = pbuf_rbe & lane_mask;
      end else if (read_cut_high_q) begin
        push_beat.be = pbuf_rbe & ~lane_mask;
      end
    end else begin
      push_beat.data = DATA_W'(store_word) << {store_word_idx, 6'd0};
      push_beat.be   = BE_W'(store_word_be) << {store_word_idx, 3'd0};
    end
  end

  // Queue beats for the link
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (read_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + (FIFO_PTR_W + 1)'(read_q) - (FIFO_PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      fifo_q[wr_ptr_q] <= push_beat;
    end
  end

  assign out_valid = port_rst_n && count_q != '0;
  assign out_sop = fifo_q[rd_ptr_q].sop;
  assign out_eop = fifo_q[rd_ptr_q].eop;
  assign out_hdr = fifo_q[rd_ptr_q].hdr;
  assign out_data = fifo_q[rd_ptr_q].data;
  assign out_be = fifo_q[rd_ptr_q].be;

endmodule
