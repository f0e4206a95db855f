// Frame receive and admission

module ukv_rx
  import ukv_pkg::*;
#(
    parameter bit PUT_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic            [DATA_W-1:0] mac_rx_tdata,
    input  logic            [  BE_W-1:0] mac_rx_tkeep,
    input  logic                         mac_rx_tlast,
    input  logic                         mac_rx_tuser,
    input  logic                         mac_rx_tvalid,
    output logic                         mac_rx_tready,
           ukv_cfg_if.unit               cfg,
           ukv_admit_if.rx               admit,
           ukv_bufwr_if.src              stage,
           ukv_event_if.src              evt
);

  localparam int unsigned BEAT_W = 11;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned KEY_HIGH_BYTES = FRAME_VALUE_OFFSET - BE_W;
  localparam int unsigned KEY_LOW_BYTES = BE_W - FRAME_KEY_OFFSET;
  localparam int unsigned ODD_KEY_LANE = FRAME_KEY_OFFSET - BATCH_KEY_STRIDE;
  localparam int unsigned BATCH_BEATS = BATCH_MAX / 2;

  logic                                   in_frame;
  logic [          BEAT_W-1:0]            beat;
  logic [           CTX_W-1:0]            frame_ctx;
  logic                                   open;
  logic                                   claim_open;
  logic                                   claim_q;
  logic                                   start_enable;
  logic                                   batch_hold;
  logic                                   batch_hold_next;
  logic                                   batch_claim;
  logic                                   batch_done;
  logic                                   frame_multi;
  logic                                   in_multi;
  logic                                   multi_q;
  logic                                   accept;
  logic                                   start;
  logic                                   stage_room;
  logic                                   admit_room;

  logic                                   in_valid;
  logic                                   in_first;
  logic                                   in_last;
  logic                                   in_error;
  logic [          BEAT_W-1:0]            in_beat;
  logic [           CTX_W-1:0]            in_ctx;
  logic [          DATA_W-1:0]            in_data;
  logic [            BE_W-1:0]            in_keep;

  logic [          DATA_W-1:0]            beat0;
  logic [8*KEY_HIGH_BYTES-1:0]            key_high;
  logic [ 8*KEY_LOW_BYTES-1:0]            key_tail;
  logic [       BATCH_MAX-1:1][KEY_W-1:0] batch_key;

  logic                                   s2_valid;
  logic                                   s2_last;
  logic                                   s2_error;
  logic [          BEAT_W-1:0]            s2_beat;
  logic [           CTX_W-1:0]            s2_ctx;
  logic [            BE_W-1:0]            s2_keep;

  logic [           SEQ_W-1:0]            gen_seq;
  logic [           SEQ_W-1:0]            done_seq;
  logic                                   udp_valid;
  logic                                   udp_ok;

  // Reset the unit from a registered copy of rst_n, so that the port drives only the gates that
  // hold mac_rx_tready and the outputs to other units low. The copy also stands for a running
  // flag, because it rises in the first cycle after reset, when the registers are still in reset.
  logic                                   unit_rst_n;

  always_ff @(posedge clk) begin
    unit_rst_n <= rst_n;
  end

  // Hold frame starts from the last beat of a MULTI_GET until its keys have left the check
  // stage. The hold is folded into the registered engine enable, so the start and claim
  // terms keep their depth. A write to CTRL takes effect a cycle later.
  assign in_multi = (in_data[8*(FRAME_KV_OFFSET+2)+:8] == OP_MULTI_GET);
  assign frame_multi = (in_valid && in_first) ? in_multi : multi_q;
  assign batch_hold_next = (batch_hold && !batch_done) ||
      (accept && mac_rx_tlast && in_frame && frame_multi);

  always_ff @(posedge clk) begin
    if (in_valid && in_first) begin
      multi_q <= in_multi;
    end
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      batch_hold   <= 1'b0;
      start_enable <= 1'b0;
    end else begin
      batch_hold   <= batch_hold_next;
      start_enable <= cfg.cfg.engine_enable && !batch_hold_next;
    end
  end

  // Claim the offered context on the first beat of every frame; after reset the
  // first beat is taken as a frame start because the MAC restarts at a boundary
  assign start = !in_frame;
  assign open = unit_rst_n && stage_room &&
      (in_frame || (admit.free_valid && admit_room && start_enable));
  assign mac_rx_tready = rst_n && open;

  // Leave rst_n out of the accept and the claim to keep them off the reset tree. A beat taken in
  // the first cycle of reset is dropped, because the context table and this unit are then reset.
  // The claim is built apart and drives only claim_q, so that the two valids meet it at its
  // last gate. The admission credits follow the claim a cycle later. The extra contexts of a
  // batch are claimed from a register while frame starts are held, so the two terms never meet.
  assign accept = mac_rx_tvalid && open;
  assign claim_open = start && unit_rst_n && stage_room && admit_room && start_enable;
  assign admit.claim = (mac_rx_tvalid && admit.free_valid && claim_open) ||
      (admit.free_valid && batch_claim);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      in_frame <= 1'b0;
      beat     <= '0;
    end else begin
      if (accept) begin
        in_frame <= !mac_rx_tlast;
        if (mac_rx_tlast) begin
          beat <= '0;
        end else if (beat != '1) begin
          beat <= beat + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      frame_ctx <= admit.free_ctx;
    end
  end

  // Register the beat in every cycle, it is read only with in_valid. This keeps the load of the
  // beat registers off accept and so off the claim.
  always_ff @(posedge clk) begin
    in_data  <= mac_rx_tdata;
    in_keep  <= mac_rx_tkeep;
    in_last  <= mac_rx_tlast;
    in_error <= mac_rx_tuser;
    in_first <= start;
    in_beat  <= beat;
    in_ctx   <= start ? admit.free_ctx : frame_ctx;
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      claim_q  <= 1'b0;
      in_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      claim_q  <= admit.claim;
      in_valid <= accept;
      s2_valid <= in_valid;
    end
  end

  // Keep the first beat and the rest of the key for the checks
  always_ff @(posedge clk) begin
    if (in_valid && in_first) begin
      beat0 <= in_data;
    end
    if (in_valid && in_beat == BEAT_W'(1)) begin
      key_high <= in_data[8*KEY_HIGH_BYTES-1:0];
    end
    if (in_valid) begin
      s2_last  <= in_last;
      s2_error <= in_error;
      s2_beat  <= in_beat;
      s2_ctx   <= in_ctx;
      s2_keep  <= in_keep;
    end
  end

  // Keep the key fields of a batch. Odd keys lie whole at one lane, even keys start at the
  // lane of key 0 and end in the next beat.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      key_tail <= in_data[DATA_W-1-:8*KEY_LOW_BYTES];
    end
    for (int b = 1; b <= BATCH_BEATS; b++) begin
      if (in_valid && in_beat == BEAT_W'(b)) begin
        if (b > 1) begin
          batch_key[2*b-2] <= {in_data[8*KEY_HIGH_BYTES-1:0], key_tail};
        end
        batch_key[2*b-1] <= in_data[8*ODD_KEY_LANE+:KEY_W];
      end
    end
  end

  // Sum the datagram
  ukv_rx_udp u_udp (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_last  (in_last),
      .in_data  (in_data),
      .in_keep  (in_keep),
      .sum_valid(udp_valid),
      .sum_ok   (udp_ok)
  );

  // Stage the PUT image
  if (PUT_EN) begin : g_stage
    ukv_rx_stage #(
        .BEAT_W(BEAT_W),
        .SEQ_W (SEQ_W)
    ) u_stage (
        .clk       (clk),
        .rst_n     (unit_rst_n),
        .port_rst_n(rst_n),
        .in_valid  (in_valid),
        .accept    (accept),
        .in_first  (in_first),
        .in_last   (in_last),
        .in_beat   (in_beat),
        .in_ctx    (in_ctx),
        .in_data   (in_data),
        .room      (stage_room),
        .gen_seq   (gen_seq),
        .done_seq  (done_seq),
        .stage     (stage)
    );
  end else begin : g_no_stage
    assign stage_room  = 1'b1;
    assign gen_seq     = '0;
    assign done_seq    = '0;
    assign stage.valid = 1'b0;
    assign stage.ctx   = '0;
    assign stage.line  = '0;
    assign stage.data  = '0;
  end

  // Check the frame and admit the request
  ukv_rx_check #(
      .PUT_EN(PUT_EN),
      .TABLES(TABLES),
      .BEAT_W(BEAT_W),
      .SEQ_W (SEQ_W)
  ) u_check (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .port_rst_n   (rst_n),
      .snap_valid   (s2_valid && s2_last),
      .snap_beat0   (beat0),
      .snap_key_high(key_high),
      .snap_keys    (batch_key),
      .snap_beat    (s2_beat),
      .snap_keep    (s2_keep),
      .snap_error   (s2_error),
      .snap_ctx     (s2_ctx),
      .snap_seq     (gen_seq),
      .udp_valid    (udp_valid),
      .udp_ok       (udp_ok),
      .done_seq     (done_seq),
      .claimed      (claim_q),
      .room         (admit_room),
      .batch_claim  (batch_claim),
      .batch_done   (batch_done),
      .cfg          (cfg),
      .admit        (admit),
      .evt          (evt)
  );

endmodule
