// Read tag slot formal harness

module ukv_rd_tags_formal
  import ukv_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   alloc_valid,
    input logic                   end_valid,
    input logic [READ_SLOT_W-1:0] end_slot,
    input logic                   end_malformed,
    input logic                   end_stamped,
    input logic                   sent_valid,
    input logic [READ_SLOT_W-1:0] sent_slot,
    input logic [            1:0] sent_gen_bits,
    input logic                   advance_valid,
    input logic [READ_SLOT_W-1:0] advance_slot,
    input logic                   timeout_valid,
    input logic [READ_SLOT_W-1:0] timeout_slot,
    input logic                   release_valid,
    input logic [READ_SLOT_W-1:0] release_slot,
    input logic                   restamp_valid,
    input logic [READ_SLOT_W-1:0] restamp_slot,
    input logic [READ_SLOT_W-1:0] watch_in
);

  logic                   pick_valid;
  logic [READ_SLOT_W-1:0] pick_slot;
  logic [READ_SLOT_W-1:0] watch;
  logic                   watch_pending;
  logic                   watch_quarantined;
  logic                   watch_malformed;
  logic                   watch_restamp;

  // Look up the watched slot on the sweep port
  ukv_rd_tags u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .pick_valid       (pick_valid),
      .pick_slot        (pick_slot),
      .pick_gen_bits    (),
      .alloc_valid      (alloc_valid),
      .alloc_slot       (pick_slot),
      .alloc_ctx        ('0),
      .alloc_table      ('0),
      .alloc_first      (1'b0),
      .alloc_end_line   ('0),
      .alloc_start_line ('0),
      .alloc_to_buffer  (1'b0),
      .alloc_dword      (1'b0),
      .alloc_low_addr   ('0),
      .sent_valid       (sent_valid),
      .sent_slot        (sent_slot),
      .sent_gen_bits    (sent_gen_bits),
      .sent_accept      (),
      .cpl_slot         (watch),
      .cpl_pending      (),
      .cpl_gen_bits     (),
      .cpl_ctx          (),
      .cpl_first        (),
      .cpl_end_line     (),
      .cpl_next_line    (),
      .cpl_to_buffer    (),
      .cpl_dword        (),
      .cpl_low_addr     (),
      .advance_valid    (advance_valid),
      .advance_slot     (advance_slot),
      .advance_next_line('0),
      .advance_low_addr ('0),
      .sweep_slot       (watch),
      .sweep_pending    (watch_pending),
      .sweep_sent       (),
      .sweep_quarantined(watch_quarantined),
      .sweep_malformed  (watch_malformed),
      .sweep_restamp    (watch_restamp),
      .sweep_gen_bits   (),
      .sweep_ctx        (),
      .sweep_first      (),
      .sweep_table      (),
      .end_valid        (end_valid),
      .end_slot         (end_slot),
      .end_malformed    (end_malformed),
      .end_stamped      (end_stamped),
      .end_table        (),
      .timeout_valid    (timeout_valid),
      .timeout_slot     (timeout_slot),
      .release_valid    (release_valid),
      .release_slot     (release_slot),
      .restamp_valid    (restamp_valid),
      .restamp_slot     (restamp_slot)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Pick the watched slot during reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= watch_in;
    end
  end

  // Follow the watched slot: out from allocation until its end or release, and in quarantine
  // after a timeout or a malformed completion. A malformed one waits for its stamp when the
  // completion did not get the stamp port.
  logic watch_alloc;
  logic watch_end;
  logic watch_bad;
  logic watch_timeout;
  logic watch_release;
  logic watch_stamp;
  logic watch_out;
  logic watch_expired;
  logic watch_was_bad;
  logic watch_unstamped;

  assign watch_alloc = alloc_valid && pick_slot == watch;
  assign watch_end = end_valid && !end_malformed && end_slot == watch;
  assign watch_bad = end_valid && end_malformed && end_slot == watch;
  assign watch_timeout = timeout_valid && timeout_slot == watch;
  assign watch_release = release_valid && release_slot == watch;
  assign watch_stamp = restamp_valid && restamp_slot == watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_out <= 1'b0;
      watch_expired <= 1'b0;
    end else if (watch_alloc) begin
      watch_out <= 1'b1;
      watch_expired <= 1'b0;
    end else if (watch_timeout || watch_bad) begin
      watch_expired <= 1'b1;
    end else if (watch_end || watch_release) begin
      watch_out <= 1'b0;
      watch_expired <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_was_bad   <= 1'b0;
      watch_unstamped <= 1'b0;
    end else begin
      if (watch_alloc || watch_release) begin
        watch_was_bad <= 1'b0;
      end else if (watch_bad) begin
        watch_was_bad <= 1'b1;
      end
      if (watch_bad && !end_stamped) begin
        watch_unstamped <= 1'b1;
      end else if (watch_stamp) begin
        watch_unstamped <= 1'b0;
      end
    end
  end

  // Environment: the issue stage takes only the offered slot, a read ends or times out only
  // while pending, and the sweep stamps only a malformed slot that waits for it and releases
  // only a quarantined slot that does not
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (alloc_valid) begin
      assume (pick_valid);
    end
    if (watch_end || watch_bad || watch_timeout) begin
      assume (watch_out && !watch_expired && !((watch_end || watch_bad) && watch_timeout));
    end
    if (watch_release) begin
      assume (watch_out && watch_expired && !watch_unstamped);
    end
    if (watch_stamp) begin
      assume (watch_unstamped);
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      // A slot is handed out only while free
      if (watch_alloc) begin
        assert (!watch_out);
      end

      // The table agrees on which slots are out
      assert ((watch_pending || watch_quarantined) == watch_out);
      assert (watch_quarantined == watch_expired);

      // A malformed slot keeps its kind and waits for its stamp until it is released
      assert (watch_malformed == watch_was_bad);
      assert (!watch_was_bad || watch_expired);
      assert (watch_restamp == watch_unstamped);
      assert (!watch_unstamped || watch_was_bad);
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (watch_alloc && watch == READ_SLOT_W'(17));
      cover (watch_release && watch_was_bad);
    end
  end

endmodule
