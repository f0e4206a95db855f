// Host register requests and their completions

module ukv_rxq_host
  import ukv_pkg::*;
#(
    parameter  bit          IDO_EN  = 1'b1,
    localparam int unsigned ORDER_W = 8
) (
    input logic clk,
    input logic rst_n,

    // First beat of a host request
    // The header comes whole, the completion fields in it are not used here.
    input  logic                  req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tlp_hdr_t              req_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [DATA_W-1:0] req_data,
    input  logic                  req_bar0,
    output logic                  req_unsupported,

    input logic [15:0] completer_id,

    ukv_mmio_if.src  mmio,
    ukv_txreq_if.src txreq,

    // Write order for completions and reads
    output logic [ORDER_W-1:0] write_received,
    output logic [ORDER_W-1:0] write_applied,

    // Credits released this cycle
    output logic [CRED_H_W-1:0] release_ph,
    output logic [CRED_D_W-1:0] release_pd,
    output logic [CRED_H_W-1:0] release_nph,
    output logic [CRED_D_W-1:0] release_npd
);

  // A request holds its credit until its completion leaves, so the pending buffer always has
  // room for the request at the head of the non-posted buffer.
  localparam int unsigned PEND_DEPTH = RXQ_NONPOSTED_ENTRIES;
  localparam int unsigned LANE_W = LINE_SHIFT - 2;

  typedef struct packed {
    logic [BAR_OFFSET_W-1:0] offset;
    logic [31:0]             wdata;
    logic [3:0]              be;
  } posted_t;

  typedef struct packed {
    logic                    supported;
    logic [BAR_OFFSET_W-1:0] offset;
    logic [3:0]              be;
    logic [9:0]              tag;
    logic [15:0]             req_id;
    logic                    ro;
    logic                    ido;
    logic [6:0]              lower_addr;
    logic [11:0]             byte_count;
    logic [CRED_D_W-1:0]     data_credits;
    logic [ORDER_W-1:0]      stamp;
  } nonposted_t;

  typedef struct packed {
    logic                supported;
    logic [9:0]          tag;
    logic [15:0]         req_id;
    logic                ro;
    logic                ido;
    logic [6:0]          lower_addr;
    logic [11:0]         byte_count;
    logic [CRED_D_W-1:0] data_credits;
  } pending_t;

  // Bytes a read asks for, as PCIe defines its byte count
  function automatic logic [11:0] read_bytes(input logic [9:0] len_dw, input logic [3:0] first_be,
                                             input logic [3:0] last_be);
    logic [12:0] total;
    logic [ 1:0] head_gap;
    logic [ 1:0] tail_gap;
    total = (len_dw == '0) ? 13'd4096 : {1'b0, len_dw, 2'b00};
    if (len_dw == 10'd1) begin
      casez (first_be)
        4'b1??1: total = 13'd4;
        4'b01?1, 4'b1?10: total = 13'd3;
        4'b0011, 4'b0110, 4'b1100: total = 13'd2;
        default: total = 13'd1;
      endcase
    end else begin
      casez (first_be)
        4'b???1: head_gap = 2'd0;
        4'b??10: head_gap = 2'd1;
        4'b?100: head_gap = 2'd2;
        4'b1000: head_gap = 2'd3;
        default: head_gap = 2'd0;
      endcase
      casez (last_be)
        4'b1???: tail_gap = 2'd0;
        4'b01??: tail_gap = 2'd1;
        4'b001?: tail_gap = 2'd2;
        4'b0001: tail_gap = 2'd3;
        default: tail_gap = 2'd0;
      endcase
      total = total - 13'(head_gap) - 13'(tail_gap);
    end
    return total[11:0];
  endfunction

  // Data credits a request used, 16 bytes each
  function automatic logic [CRED_D_W-1:0] data_credits(input logic [9:0] len_dw);
    logic [10:0] dwords;
    dwords = (len_dw == '0) ? 11'd1024 : {1'b0, len_dw};
    return CRED_D_W'((dwords + 11'd3) >> 2);
  endfunction

  // Classify the request
  logic is_posted;
  logic is_nonposted;
  logic single_dword;
  logic posted_ok;
  logic posted_drop;
  logic nonposted_ok;

  assign is_posted = req_valid && (req_hdr.ttype == TLP_MWR);
  assign is_nonposted = req_valid && (req_hdr.ttype == TLP_MRD || req_hdr.ttype == TLP_CAS);
  assign single_dword = req_bar0 && (req_hdr.len_dw == 10'd1);
  assign posted_ok = is_posted && single_dword;
  assign posted_drop = is_posted && !single_dword;
  assign nonposted_ok = is_nonposted && single_dword && (req_hdr.ttype == TLP_MRD);
  assign req_unsupported = posted_drop || (is_nonposted && !nonposted_ok);

  // Order counters
  // The register block shows a write two cycles after taking it, and applied_q follows
  // issued_q by the same two cycles.
  logic [ORDER_W-1:0] received_q;
  logic [ORDER_W-1:0] issued_q;
  logic [ORDER_W-1:0] applied_q;
  logic               write_taken;
  logic               write_taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      received_q    <= '0;
      issued_q      <= '0;
      applied_q     <= '0;
      write_taken_q <= 1'b0;
    end else begin
      received_q    <= received_q + ORDER_W'(posted_ok);
      issued_q      <= issued_q + ORDER_W'(write_taken);
      write_taken_q <= write_taken;
      applied_q     <= applied_q + ORDER_W'(write_taken_q);
    end
  end

  assign write_received = received_q;
  assign write_applied  = applied_q;

  // Posted buffer
  posted_t posted_in;
  posted_t posted_head;
  logic    posted_waiting;
  logic    posted_full;

  assign posted_in = '{
          offset: req_hdr.addr[BAR_OFFSET_W-1:0],
          wdata: req_data[32*req_hdr.addr[LINE_SHIFT-1:2]+:32],
          be: req_hdr.first_be
      };

  ukv_rxq_fifo #(
      .WIDTH($bits(posted_t)),
      .DEPTH(RXQ_POSTED_ENTRIES)
  ) u_posted (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (posted_ok),
      .push_data(posted_in),
      .pop      (write_taken),
      .head     (posted_head),
      .not_empty(posted_waiting),
      .full     (posted_full)
  );

  // Non-posted buffer
  nonposted_t nonposted_in;
  nonposted_t np_head;
  logic       np_valid;
  logic       np_full;
  logic       np_pop;

  assign nonposted_in = '{
          supported: nonposted_ok,
          offset: req_hdr.addr[BAR_OFFSET_W-1:0],
          be: req_hdr.first_be,
          tag: req_hdr.tag,
          req_id: req_hdr.req_id,
          ro: req_hdr.ro,
          ido: IDO_EN && req_hdr.ido,
          lower_addr: req_hdr.addr[6:0],
          byte_count:
          (
          req_hdr.ttype == TLP_CAS
          ) ?
          12'({req_hdr.len_dw, 1'b0})
          :
          nonposted_ok
          ?
          12'd4
          :
          read_bytes
          (
              req_hdr.len_dw, req_hdr.first_be, req_hdr.last_be
          ),
          data_credits: (req_hdr.ttype == TLP_CAS) ? data_credits(req_hdr.len_dw) : '0,
          stamp: received_q
      };

  ukv_rxq_fifo #(
      .WIDTH($bits(nonposted_t)),
      .DEPTH(RXQ_NONPOSTED_ENTRIES)
  ) u_nonposted (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (is_nonposted),
      .push_data(nonposted_in),
      .pop      (np_pop),
      .head     (np_head),
      .not_empty(np_valid),
      .full     (np_full)
  );

  // Serve the register block in arrival order
  // A read goes once every write received before it was taken, ahead of any write received
  // after it. The posted head is then always a later write, since np_head.stamp counts the
  // writes received before the read. Writes also wait while an unsupported request is the
  // ordered head, because a read behind it can carry the same stamp.
  logic pend_full;
  logic np_ordered;
  logic posted_valid;
  logic read_candidate;
  logic use_read;
  logic read_taken;
  logic unsupported_go;

  // The head never runs ahead of the writes taken, so equality is enough
  assign np_ordered = np_valid && (np_head.stamp == issued_q);
  assign read_candidate = np_ordered && np_head.supported && !pend_full;
  assign unsupported_go = np_ordered && !np_head.supported && !pend_full;
  assign posted_valid = posted_waiting && !np_ordered;

  assign use_read = read_candidate;
  assign mmio.req_valid = read_candidate || posted_valid;
  assign mmio.req_write = !use_read;
  assign mmio.req_addr = use_read ? np_head.offset : posted_head.offset;
  assign mmio.req_wdata = posted_head.wdata;
  assign mmio.req_be = use_read ? np_head.be : posted_head.be;

  assign write_taken = mmio.req_valid && mmio.req_ready && !use_read;
  assign read_taken = mmio.req_valid && mmio.req_ready && use_read;
  assign np_pop = read_taken || unsupported_go;

  // Completions waiting for their data or for the transmit queue
  pending_t pend_in;
  pending_t pend_head;
  logic     pend_valid;
  logic     pend_pop;

  assign pend_in = '{
          supported: np_head.supported,
          tag: np_head.tag,
          req_id: np_head.req_id,
          ro: np_head.ro,
          ido: np_head.ido,
          lower_addr: np_head.lower_addr,
          byte_count: np_head.byte_count,
          data_credits: np_head.data_credits
      };

  ukv_rxq_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(PEND_DEPTH)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (np_pop),
      .push_data(pend_in),
      .pop      (pend_pop),
      .head     (pend_head),
      .not_empty(pend_valid),
      .full     (pend_full)
  );

  // Read data, never more than the pending completions
  logic        rdata_full;
  logic [31:0] rdata_head;
  logic        rdata_valid;
  logic        rdata_pop;

  ukv_rxq_fifo #(
      .WIDTH(32),
      .DEPTH(PEND_DEPTH)
  ) u_rdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mmio.rsp_valid),
      .push_data(mmio.rsp_rdata),
      .pop      (rdata_pop),
      .head     (rdata_head),
      .not_empty(rdata_valid),
      .full     (rdata_full)
  );

  // Send the completion
  logic [LANE_W-1:0] lane;

  assign lane = pend_head.lower_addr[LINE_SHIFT-1:2];
  assign txreq.valid = pend_valid && (!pend_head.supported || rdata_valid);
  assign txreq.sop = 1'b1;
  assign txreq.eop = 1'b1;
  assign txreq.hdr = '{
          ttype: pend_head.supported ? TLP_CPLD : TLP_CPL,
          addr: '0,
          len_dw: pend_head.supported ? 10'd1 : 10'd0,
          first_be: 4'h0,
          last_be: 4'h0,
          tag: pend_head.tag,
          req_id: pend_head.req_id,
          cpl_id: completer_id,
          ro: pend_head.ro,
          ido: pend_head.ido,
          cpl_status: pend_head.supported ? CPL_SC : CPL_UR,
          byte_count: pend_head.byte_count,
          lower_addr: pend_head.lower_addr
      };
  // Send zero data with a UR completion, since the read data head can change while it is held
  assign txreq.data = pend_head.supported ? {(DATA_W / 32) {rdata_head}} : '0;
  assign txreq.be = pend_head.supported ? (BE_W'(4'hF) << {lane, 2'b00}) : '0;

  assign pend_pop = txreq.valid && txreq.ready;
  assign rdata_pop = pend_pop && pend_head.supported;

  // Release a write credit when the write is taken, a request credit when its completion is
  assign release_ph = CRED_H_W'(write_taken) + CRED_H_W'(posted_drop);
  assign release_pd = CRED_D_W'(write_taken) + (posted_drop ? data_credits(req_hdr.len_dw) : '0);
  assign release_nph = CRED_H_W'(pend_pop);
  assign release_npd = pend_pop ? pend_head.data_credits : '0;

endmodule
