// Lock slot

module ukv_lock_slot
  import ukv_pkg::*;
#(
    parameter bit          PUT_EN = 1'b1,
    parameter int unsigned TABLES = NUM_TABLES
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [31:0] cpl_timeout,
    input logic [31:0] lease,
    input logic [STAMP_W-1:0] stamp,

    // Allocation and commands of the owner
    // An acquire carries no image size and later commands keep the owner fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  alloc,
    input  lock_cmd_t             alloc_cmd,
    input  logic                  cmd_valid,
    input  lock_cmd_t             cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  cmd_ready,
    output logic                  held,
    output logic                  free,
    output logic                  owned,
    output logic      [CTX_W-1:0] owner,

    // Lifetime limit of the request
    output logic [STAMP_W-1:0] deadline,
    output logic               overdue,
    output logic               overdue_next,

    // CAS request
    output logic                   cas_req,
    output logic [LINE_ADDR_W-1:0] cas_line_addr,
    output logic [  VERSION_W-1:0] cas_version,
    output logic [    TABLE_W-1:0] table_id,
    output logic [ LOCK_GEN_W-1:0] gen,
    input  logic                   cas_load,
    input  logic                   cas_accept,

    // CAS send or discard notice, completion and backoff
    output logic                 cas_wait,
    output logic                 cancel,
    input  logic                 sent,
    input  logic                 discard,
    output logic                 cas_sent,
    input  logic                 cpl_valid,
    input  logic                 cpl_error,
    input  logic [VERSION_W-1:0] cpl_value,
    input  logic [VERSION_W-1:0] cpl_value_next,
    output logic                 cas_failed,
    output logic                 backoff_start,
    output logic [          3:0] backoff_attempt,
    input  logic                 backoff_valid,
    input  logic [         31:0] backoff_delay,

    // Release write
    output logic    wr_req,
    output wr_cmd_t wr_cmd,
    input  logic    wr_load,
    output logic    wr_wait,
    input  logic    wr_done,
    input  logic    wr_skipped,

    // Lock event
    output logic      evt_req,
    output lock_evt_t evt,
    input  logic      evt_load,

    // Error report, formed from the code, line address and version
    output logic      err_req,
    output err_code_e err_code,
    input  logic      err_load,

    // Read-only lock record, and the object of the lock while it is held
    output lock_rec_t  rec,
    output lock_hold_t hold
);

  typedef enum logic [3:0] {
    SLOT_FREE,
    SLOT_QUARANTINE,
    SLOT_CAS_REQ,
    SLOT_CAS_OUT,
    SLOT_CAS_WAIT,
    SLOT_BACKOFF_CALC,
    SLOT_BACKOFF,
    SLOT_HELD,
    SLOT_OWNED,
    SLOT_WR_REQ,
    SLOT_WR_WAIT,
    SLOT_EVENT
  } slot_state_e;

  typedef enum logic [1:0] {
    REL_FINAL,
    REL_RESTART,
    REL_EXPIRED
  } release_e;

  slot_state_e                   state;
  slot_state_e                   after_evt;
  release_e                      rel_kind;
  lock_evt_e                     evt_kind;
  logic        [      CTX_W-1:0] ctx;
  logic                          is_put;
  logic                          conditional;
  logic        [LINE_ADDR_W-1:0] line_addr;
  logic        [  VERSION_W-1:0] version;
  logic                          with_image;
  logic                          with_delete;
  logic        [LINE_ADDR_W-1:0] bucket_line;
  logic        [ SLOT_IDX_W-1:0] bucket_slot;
  logic        [OBJ_LINES_W-1:0] image_lines;
  logic                          take_alloc;
  logic        [            3:0] odd_count;
  logic        [           31:0] timer;
  logic        [           31:0] lease_left;
  logic                          lease_run;
  logic                          expired;
  logic                          err_pend;
  logic                          grant;
  logic                          take_acquire;
  logic                          take_grant;
  logic                          drop_hold;

  assign expired = lease_run && (lease_left == '0);
  assign grant = cpl_value == version;

  // Allocation of a free slot, and a later acquire of the owner
  assign take_alloc = (state == SLOT_FREE) && alloc;
  assign take_acquire = (state == SLOT_OWNED) && cmd_valid && (cmd.op == LK_ACQUIRE) &&
      !overdue && !expired;

  // Lock taken, and lock given up by its release command or a finish
  assign take_grant = (state == SLOT_CAS_WAIT) && cpl_valid && !cpl_error && grant;
  assign drop_hold = wr_load || ((state == SLOT_HELD) && cmd_valid && (cmd.op == LK_FINISH));

  // Status toward the arbiters
  assign cmd_ready = (state == SLOT_HELD) || (state == SLOT_OWNED);
  assign held = state == SLOT_HELD;
  assign free = state == SLOT_FREE;
  assign owned = (state != SLOT_FREE) && (state != SLOT_QUARANTINE);
  assign owner = ctx;
  assign cas_req = (state == SLOT_CAS_REQ) && !overdue;
  assign cas_line_addr = line_addr;
  assign cas_version = version;
  assign cas_wait = state == SLOT_CAS_WAIT;
  assign cancel = overdue && ((state == SLOT_CAS_OUT) || ((state == SLOT_CAS_WAIT) && !cas_sent));
  assign wr_req = state == SLOT_WR_REQ;
  assign wr_wait = state == SLOT_WR_WAIT;
  assign evt_req = state == SLOT_EVENT;
  assign err_req = err_pend;

  assign cas_failed = cpl_valid && !cpl_error && !grant;
  assign backoff_start = cas_failed && !expired && cpl_value[0];
  assign backoff_attempt = odd_count + 1'b1;

  assign wr_cmd.ctx = ctx;
  assign wr_cmd.with_image = with_image;
  assign wr_cmd.with_delete = with_delete;
  assign wr_cmd.table_id = table_id;
  assign wr_cmd.line_addr = line_addr;
  assign wr_cmd.lines = image_lines;
  assign wr_cmd.release_version = version + VERSION_W'(2);
  assign wr_cmd.deadline = deadline;
  assign wr_cmd.bucket_line = bucket_line;
  assign wr_cmd.slot = bucket_slot;

  assign evt.ctx = ctx;
  assign evt.evt = evt_kind;
  assign evt.version = (evt_kind == LE_RELEASED) ? version + VERSION_W'(2) : version;

  // Table of the operation
  if (TABLES > 1) begin : g_table
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_id <= '0;
      end else if (take_alloc) begin
        table_id <= alloc_cmd.table_id;
      end else if (take_acquire) begin
        table_id <= cmd.table_id;
      end
    end
  end else begin : g_one_table
    assign table_id = '0;
  end

  // PUT image or DELETE writes of the final release
  // Both flags are set only by the final release and cleared while the slot is free, so a
  // restart or an expired release never carries writes ahead of the release.
  if (PUT_EN) begin : g_image
    logic take_release;

    assign take_release = (state == SLOT_HELD) && cmd_valid && (cmd.op == LK_RELEASE);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        is_put      <= 1'b0;
        conditional <= 1'b0;
        with_image  <= 1'b0;
        with_delete <= 1'b0;
        image_lines <= '0;
      end else begin
        if (take_alloc) begin
          is_put      <= alloc_cmd.is_put;
          conditional <= alloc_cmd.conditional;
        end else if (take_acquire) begin
          conditional <= cmd.conditional;
        end
        if (state == SLOT_FREE) begin
          with_image  <= 1'b0;
          with_delete <= 1'b0;
        end else if (take_release) begin
          with_image  <= is_put && !cmd.delete_writes && (cmd.lines != '0);
          with_delete <= is_put && cmd.delete_writes;
          image_lines <= cmd.lines;
        end
      end
    end

    // Keep the bucket slot that links the object
    always_ff @(posedge clk) begin
      if (take_release) begin
        bucket_line <= cmd.bucket_line;
        bucket_slot <= cmd.slot;
      end
    end

    // Publish the held lock's object
    logic hold_valid;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_valid <= 1'b0;
      end else if (take_grant) begin
        hold_valid <= 1'b1;
      end else if (drop_hold) begin
        hold_valid <= 1'b0;
      end
    end

    assign hold.valid     = hold_valid;
    assign hold.ctx       = ctx;
    assign hold.line_addr = line_addr;
  end else begin : g_no_image
    logic unused_hold;

    assign unused_hold = take_grant ^ drop_hold;
    assign is_put      = 1'b0;
    assign conditional = 1'b0;
    assign with_image  = 1'b0;
    assign with_delete = 1'b0;
    assign image_lines = '0;
    assign bucket_line = '0;
    assign bucket_slot = '0;
    assign hold        = '0;
  end

  // Deadline of the request, kept from its first acquire
  // The flag stays set until the next allocation, so a request held 2^31 cycles past its deadline
  // stays overdue when the wrapping difference turns positive again. It reads zero in the cycle
  // after the allocation, which at most lets the first CAS be picked, and the CAS registers drop
  // that CAS a cycle later.
  logic [STAMP_W-1:0] behind;

  // Compare with the next stamp, deadline - stamp - 1 is negative once it is past
  assign behind = deadline + ~stamp;
  assign overdue_next = !take_alloc && (overdue || (behind[STAMP_W-1] && !free));

  always_ff @(posedge clk) begin
    if (take_alloc) begin
      deadline <= alloc_cmd.deadline;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overdue <= 1'b0;
    end else begin
      overdue <= overdue_next;
    end
  end

  // Lease runs from the first CAS of the operation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lease_run  <= 1'b0;
      lease_left <= '0;
    end else if (state == SLOT_FREE || state == SLOT_QUARANTINE) begin
      lease_run <= 1'b0;
    end else if (cas_accept && !lease_run) begin
      lease_run  <= 1'b1;
      lease_left <= lease;
    end else if (lease_run && lease_left != '0) begin
      lease_left <= lease_left - 1'b1;
    end
  end

  // Slot state machine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= SLOT_FREE;
      after_evt <= SLOT_FREE;
      rel_kind  <= REL_FINAL;
      evt_kind  <= LE_GRANTED;
      gen       <= '0;
      timer     <= '0;
      cas_sent  <= 1'b0;
      odd_count <= '0;
      err_pend  <= 1'b0;
      err_code  <= ERR_NONE;
      rec       <= '0;
      ctx       <= '0;
      line_addr <= '0;
      version   <= '0;
    end else begin
      if (timer != '0) begin
        timer <= timer - 1'b1;
      end
      if (err_load) begin
        err_pend <= 1'b0;
      end

      // Drop a released record 2^30 to 2^31 cycles after its release, before the wrapping
      // stamp compare could take it for an unreleased one
      if (rec.valid && rec.released &&
          (stamp[STAMP_W-1-:2] == rec.release_stamp[STAMP_W-1-:2] + 2'd2)) begin
        rec.valid <= 1'b0;
      end

      case (state)
        SLOT_FREE: begin
          if (alloc) begin
            ctx       <= alloc_cmd.ctx;
            line_addr <= alloc_cmd.line_addr;
            version   <= alloc_cmd.version;
            odd_count <= '0;
            state     <= SLOT_CAS_REQ;
          end
        end

        SLOT_CAS_REQ: begin
          if (cas_load) begin
            state <= SLOT_CAS_OUT;
          end else if (overdue) begin
            evt_kind  <= LE_EXPIRED;
            after_evt <= SLOT_FREE;
            state     <= SLOT_EVENT;
          end else if (expired) begin
            evt_kind  <= LE_BUSY;
            after_evt <= SLOT_FREE;
            state     <= SLOT_EVENT;
          end
        end

        // The CAS registers drop an overdue CAS in the cycle the slot gives it up
        SLOT_CAS_OUT: begin
          if (cas_accept) begin
            cas_sent <= 1'b0;
            state    <= SLOT_CAS_WAIT;
          end else if (overdue) begin
            evt_kind  <= LE_EXPIRED;
            after_evt <= SLOT_FREE;
            state     <= SLOT_EVENT;
          end
        end

        // The timeout runs from the cycle the CAS is taken on the PCIe transmit stream. A CAS
        // held back for credits stays inside the engine and must not be given up.
        SLOT_CAS_WAIT: begin
          if (sent) begin
            cas_sent <= 1'b1;
            timer    <= cpl_timeout;
          end
          if (cpl_valid) begin
            if (cpl_error) begin
              gen       <= gen + 1'b1;
              err_pend  <= 1'b1;
              err_code  <= ERR_CAS_STATUS;
              evt_kind  <= LE_ERROR;
              after_evt <= SLOT_QUARANTINE;
              state     <= SLOT_EVENT;
            end else if (grant) begin
              // A locked GET changes no data, so its record excuses v to v+2
              rec.valid     <= !is_put;
              rec.released  <= 1'b0;
              rec.line_addr <= line_addr;
              rec.version   <= version;
              if (expired) begin
                rel_kind <= REL_EXPIRED;
                state    <= SLOT_WR_REQ;
              end else begin
                evt_kind  <= LE_GRANTED;
                after_evt <= SLOT_HELD;
                state     <= SLOT_EVENT;
              end
            end else if (expired) begin
              evt_kind  <= LE_BUSY;
              after_evt <= SLOT_FREE;
              state     <= SLOT_EVENT;
            end else if (cpl_value[0]) begin
              // A conditional CAS keeps its compare value through the backoff
              if (!conditional) begin
                version <= cpl_value_next;
              end
              // Hold the count at 15. The attempt then reads 0, which the backoff takes as 16,
              // because it subtracts one in four bits before the BACKOFF_MAX limit.
              if (odd_count != '1) begin
                odd_count <= backoff_attempt;
              end
              state <= SLOT_BACKOFF_CALC;
            end else if (conditional) begin
              // Report the even value found and keep the slot without the lock. The version
              // register carries the event value, and the next acquire loads a new compare value.
              version   <= cpl_value;
              evt_kind  <= LE_CHANGED;
              after_evt <= SLOT_OWNED;
              state     <= SLOT_EVENT;
            end else begin
              version <= cpl_value;
              state   <= SLOT_CAS_REQ;
            end
          end else if (discard) begin
            // No completion follows a discard. The generation still moves on, so that a CAS
            // that did leave could only be taken as stale.
            gen       <= gen + 1'b1;
            evt_kind  <= LE_EXPIRED;
            after_evt <= SLOT_FREE;
            state     <= SLOT_EVENT;
          end else if (cas_sent && timer == '0) begin
            // The lock may belong to a host writer, so a timeout never releases
            gen       <= gen + 1'b1;
            err_pend  <= 1'b1;
            err_code  <= ERR_CAS_TIMEOUT;
            evt_kind  <= LE_ERROR;
            after_evt <= SLOT_QUARANTINE;
            state     <= SLOT_EVENT;
          end
        end

        SLOT_BACKOFF_CALC: begin
          if (overdue) begin
            evt_kind  <= LE_EXPIRED;
            after_evt <= SLOT_FREE;
            state     <= SLOT_EVENT;
          end else if (expired) begin
            evt_kind  <= LE_BUSY;
            after_evt <= SLOT_FREE;
            state     <= SLOT_EVENT;
          end else if (backoff_valid) begin
            timer <= backoff_delay;
            state <= SLOT_BACKOFF;
          end
        end

        SLOT_BACKOFF: begin
          if (overdue) begin
            evt_kind  <= LE_EXPIRED;
            after_evt <= SLOT_FREE;
            state     <= SLOT_EVENT;
          end else if (expired) begin
            evt_kind  <= LE_BUSY;
            after_evt <= SLOT_FREE;
            state     <= SLOT_EVENT;
          end else if (timer == '0) begin
            state <= SLOT_CAS_REQ;
          end
        end

        SLOT_HELD: begin
          if (cmd_valid) begin
            case (cmd.op)
              LK_RELEASE: begin
                rel_kind <= REL_FINAL;
                state    <= SLOT_WR_REQ;
              end
              LK_RESTART: begin
                rel_kind <= REL_RESTART;
                state    <= SLOT_WR_REQ;
              end
              LK_FINISH: begin
                state <= SLOT_FREE;
              end
              // Read again under the lock, or give it up once the lease is over
              LK_RETRY: begin
                if (expired) begin
                  rel_kind <= REL_FINAL;
                  state    <= SLOT_WR_REQ;
                end else begin
                  evt_kind  <= LE_GRANTED;
                  after_evt <= SLOT_HELD;
                  state     <= SLOT_EVENT;
                end
              end
              default: begin
                evt_kind  <= LE_GRANTED;
                after_evt <= SLOT_HELD;
                state     <= SLOT_EVENT;
              end
            endcase
          end
        end

        // Lock given back by a restart or not taken by a conditional CAS, the lease still runs
        SLOT_OWNED: begin
          if (cmd_valid) begin
            case (cmd.op)
              LK_ACQUIRE: begin
                if (overdue) begin
                  evt_kind  <= LE_EXPIRED;
                  after_evt <= SLOT_FREE;
                  state     <= SLOT_EVENT;
                end else if (expired) begin
                  evt_kind  <= LE_BUSY;
                  after_evt <= SLOT_FREE;
                  state     <= SLOT_EVENT;
                end else begin
                  // Count odd results again on another object, and on from before on the same one
                  if (cmd.line_addr != line_addr) begin
                    odd_count <= '0;
                  end
                  line_addr <= cmd.line_addr;
                  version   <= cmd.version;
                  state     <= SLOT_CAS_REQ;
                end
              end
              LK_FINISH: begin
                state <= SLOT_FREE;
              end
              LK_RELEASE: begin
                evt_kind  <= LE_RELEASED;
                after_evt <= SLOT_FREE;
                state     <= SLOT_EVENT;
              end
              default: begin
                evt_kind  <= expired ? LE_BUSY : LE_RELEASED;
                after_evt <= expired ? SLOT_FREE : SLOT_OWNED;
                state     <= SLOT_EVENT;
              end
            endcase
          end
        end

        SLOT_WR_REQ: begin
          if (wr_load) begin
            rec.released      <= 1'b1;
            rec.release_stamp <= stamp;
            state             <= SLOT_WR_WAIT;
          end
        end

        SLOT_WR_WAIT: begin
          if (wr_done) begin
            state <= SLOT_EVENT;
            case (rel_kind)
              // The release is written either way, so the slot is freed
              REL_FINAL: begin
                evt_kind  <= wr_skipped ? LE_EXPIRED : LE_RELEASED;
                after_evt <= SLOT_FREE;
              end
              REL_RESTART: begin
                evt_kind  <= expired ? LE_BUSY : LE_RELEASED;
                after_evt <= expired ? SLOT_FREE : SLOT_OWNED;
              end
              default: begin
                evt_kind  <= LE_BUSY;
                after_evt <= SLOT_FREE;
              end
            endcase
          end
        end

        SLOT_EVENT: begin
          if (evt_load) begin
            state <= after_evt;
            if (after_evt == SLOT_QUARANTINE) begin
              timer <= cpl_timeout;
            end
          end
        end

        SLOT_QUARANTINE: begin
          if (timer == '0) begin
            state <= SLOT_FREE;
          end
        end

        default: begin
          state <= SLOT_FREE;
        end
      endcase
    end
  end

endmodule
