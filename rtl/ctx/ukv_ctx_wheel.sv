// Backoff timing wheel

module ukv_ctx_wheel
  import ukv_pkg::*;
  import ukv_ctx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               insert_valid,
    input logic [  CTX_W-1:0] insert_ctx,
    input logic [DELAY_W-1:0] insert_delay,

    output logic             expire_valid,
    output logic [CTX_W-1:0] expire_ctx
);

  // Slot lists and the due list
  logic [WHEEL_SLOT_W-1:0] now;
  logic [ WHEEL_SLOTS-1:0] slot_busy;
  logic [       CTX_W-1:0] slot_head    [WHEEL_SLOTS];
  logic [       CTX_W-1:0] slot_tail    [WHEEL_SLOTS];
  logic [       CTX_W-1:0] link         [    NUM_CTX];
  logic [    ROUNDS_W-1:0] rounds       [    NUM_CTX];
  logic [WHEEL_SLOT_W-1:0] home         [    NUM_CTX];
  logic                    due_busy;
  logic [       CTX_W-1:0] due_head;
  logic [       CTX_W-1:0] due_tail;

  logic [    ROUNDS_W-1:0] head_rounds;
  logic                    head_expires;
  logic                    head_requeue;
  logic                    pop;
  logic [WHEEL_SLOT_W-1:0] insert_slot;
  logic [WHEEL_SLOT_W-1:0] requeue_slot;
  logic                    put_valid;
  logic [       CTX_W-1:0] put_ctx;
  logic [WHEEL_SLOT_W-1:0] put_slot;
  logic [    ROUNDS_W-1:0] put_rounds;
  logic                    put_due;
  logic                    put_list;
  logic                    put_busy;
  logic [       CTX_W-1:0] put_tail;
  logic                    take;
  logic [       CTX_W-1:0] take_head;
  logic [       CTX_W-1:0] take_tail;
  logic                    rest_busy;
  logic [       CTX_W-1:0] rest_head;

  // Look at the head of the due list
  assign head_rounds  = rounds[due_head];
  assign head_expires = due_busy && (head_rounds == '0);
  assign head_requeue = due_busy && (head_rounds != '0) && !insert_valid;
  assign pop          = head_expires || head_requeue;

  assign expire_valid = head_expires;
  assign expire_ctx   = due_head;

  // Choose the insertion, a new backoff wins over a requeue
  assign insert_slot  = now + insert_delay[WHEEL_SLOT_W-1:0];
  assign requeue_slot = home[due_head];
  assign put_valid    = insert_valid || head_requeue;
  assign put_ctx      = insert_valid ? insert_ctx : due_head;
  assign put_slot     = insert_valid ? insert_slot : requeue_slot;
  assign put_rounds   = insert_valid ? insert_delay[DELAY_W-1:WHEEL_SLOT_W] : head_rounds - 1'b1;

  // An insertion into the slot being taken joins the due list, because this
  // visit of the slot already counts for it
  assign put_due      = insert_valid ? (insert_delay[WHEEL_SLOT_W-1:0] == '0) :
      (head_requeue && requeue_slot == now);
  assign put_list     = put_valid && !put_due;

  // Read the list state of both candidate slots and choose afterwards, which
  // keeps the choice out of the slot reads that the link write waits for
  assign put_busy     = insert_valid ? slot_busy[insert_slot] : slot_busy[requeue_slot];
  assign put_tail     = insert_valid ? slot_tail[insert_slot] : slot_tail[requeue_slot];

  // Take the current slot
  assign take         = slot_busy[now];
  assign take_head    = slot_head[now];
  assign take_tail    = slot_tail[now];

  // Keep what remains of the due list after the pop
  assign rest_busy    = due_busy && !(pop && (due_head == due_tail));
  assign rest_head    = pop ? link[due_head] : due_head;

  // Update the list pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now       <= '0;
      slot_busy <= '0;
      due_busy  <= 1'b0;
      due_head  <= '0;
      due_tail  <= '0;
    end else begin
      now      <= now + 1'b1;
      due_busy <= rest_busy || take || put_due;
      due_head <= rest_busy ? rest_head : (take ? take_head : put_ctx);
      due_tail <= put_due ? put_ctx : (take ? take_tail : due_tail);
      if (take) begin
        slot_busy[now] <= 1'b0;
      end
      if (put_list) begin
        slot_busy[put_slot] <= 1'b1;
      end
    end
  end

  // Update the links, which are only read behind a busy bit
  always_ff @(posedge clk) begin
    // Join the taken slot and the redirected insertion to the due list
    if (rest_busy && take) begin
      link[due_tail] <= take_head;
    end
    if (put_due && take) begin
      link[take_tail] <= put_ctx;
    end
    if (put_due && !take && rest_busy) begin
      link[due_tail] <= put_ctx;
    end

    // Append the insertion to its slot list
    if (put_list) begin
      if (put_busy) begin
        link[put_tail] <= put_ctx;
      end else begin
        slot_head[put_slot] <= put_ctx;
      end
      slot_tail[put_slot] <= put_ctx;
    end

    if (put_valid) begin
      rounds[put_ctx] <= put_rounds;
      home[put_ctx]   <= put_slot;
    end
  end

endmodule
