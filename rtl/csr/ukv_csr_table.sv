// Table descriptor registers

module ukv_csr_table
  import ukv_pkg::*;
#(
    parameter bit          PUT_EN  = 1'b1,
    parameter bit          IDO_EN  = 1'b1,
    parameter int unsigned SOURCES = 7
) (
    input logic clk,
    input logic rst_n,

    // Register access, offset within the descriptor
    input  logic                    write_en,
    input  logic [BAR_OFFSET_W-1:0] reg_offset,
    input  logic [            31:0] write_data,
    output logic [            31:0] read_word,

    // LIFETIME write, which flushes every table
    input logic flush_all,

    // In-flight count pulses for this table
    input logic [SOURCES-1:0] inflight_inc,
    input logic [SOURCES-1:0] inflight_dec,

    output table_cfg_t table_cfg,
    output logic       flush
);

  localparam int unsigned BASE_LOW_W = 32 - LINE_SHIFT;
  localparam int unsigned AMOUNT_W = $clog2(SOURCES + 1);
  localparam int unsigned INFLIGHT_W = CTX_W + 1;

  logic [ BASE_LOW_W-1:0] base_low_q;
  logic [           31:0] base_high_q;
  logic [     GEOM_W-1:0] geom_q;
  logic [           15:0] req_id_q;
  logic                   enable_q;
  logic                   put_q;
  logic                   ido_q;
  logic                   delete_q;
  logic                   cache_q;
  logic [FLUSH_GEN_W-1:0] flush_gen_q;
  logic                   flush_q;
  logic                   flush_write;
  logic [ INFLIGHT_W-1:0] inflight_q;

  // Read the addressed word
  always_comb begin
    read_word = '0;
    case (reg_offset)
      REG_TBL_BASE_LO:  read_word = {base_low_q, LINE_SHIFT'(0)};
      REG_TBL_BASE_HI:  read_word = base_high_q;
      REG_TBL_GEOMETRY: read_word = 32'(geom_q);
      REG_TBL_REQ_ID:   read_word = 32'(req_id_q);
      REG_TBL_CTRL: begin
        read_word[TBL_CTRL_ENABLE] = enable_q;
        read_word[TBL_CTRL_PUT]    = put_q;
        read_word[TBL_CTRL_IDO]    = ido_q;
        read_word[TBL_CTRL_DELETE] = delete_q;
        read_word[TBL_CTRL_CACHE]  = cache_q;
      end
      REG_TBL_INFLIGHT: read_word = 32'(inflight_q);
      default:          read_word = '0;
    endcase
  end

  // Write the descriptor
  // Geometry above GEOM_MAX is clamped on write, so cfg needs no logic after the register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_low_q  <= '0;
      base_high_q <= '0;
      geom_q      <= '0;
      req_id_q    <= '0;
      enable_q    <= 1'b0;
      put_q       <= 1'b0;
      ido_q       <= 1'b0;
      delete_q    <= 1'b0;
      cache_q     <= 1'b0;
    end else if (write_en) begin
      case (reg_offset)
        REG_TBL_BASE_LO: base_low_q <= write_data[31:LINE_SHIFT];
        REG_TBL_BASE_HI: base_high_q <= write_data;
        REG_TBL_GEOMETRY:
        geom_q <= (write_data[GEOM_W-1:0] > GEOM_W'(GEOM_MAX)) ? GEOM_W'(GEOM_MAX) :
            write_data[GEOM_W-1:0];
        REG_TBL_REQ_ID: req_id_q <= write_data[15:0];
        REG_TBL_CTRL: begin
          enable_q <= write_data[TBL_CTRL_ENABLE];
          put_q    <= PUT_EN && write_data[TBL_CTRL_PUT];
          ido_q    <= IDO_EN && write_data[TBL_CTRL_IDO];
          delete_q <= PUT_EN && write_data[TBL_CTRL_DELETE];
          cache_q  <= write_data[TBL_CTRL_CACHE];
        end
        default: ;
      endcase
    end
  end

  // Flush the table's cache entries when a write leaves them describing another table. The
  // pulse and the new generation come from registers written at the same edge as the
  // descriptor, so both reach cfg in the cycle of the new values.
  always_comb begin
    flush_write = 1'b0;
    case (reg_offset)
      REG_TBL_BASE_LO, REG_TBL_BASE_HI, REG_TBL_GEOMETRY, REG_TBL_REQ_ID: flush_write = 1'b1;
      REG_TBL_CTRL: begin
        flush_write = !write_data[TBL_CTRL_CACHE] || !write_data[TBL_CTRL_ENABLE];
      end
      default: flush_write = 1'b0;
    endcase
  end

  // Step the generation with an enable, so the late write decode does not pass the adder
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q     <= 1'b0;
      flush_gen_q <= '0;
    end else begin
      flush_q <= flush_all || (write_en && flush_write);
      if (flush_all || (write_en && flush_write)) begin
        flush_gen_q <= flush_gen_q + 1'b1;
      end
    end
  end

  assign flush = flush_q;

  // Count requests in flight
  logic [ SOURCES-1:0] inc_q;
  logic [ SOURCES-1:0] dec_q;
  logic [AMOUNT_W-1:0] inc_amount;
  logic [AMOUNT_W-1:0] dec_amount;

  always_comb begin
    inc_amount = '0;
    dec_amount = '0;
    for (int s = 0; s < SOURCES; s++) begin
      inc_amount = inc_amount + AMOUNT_W'(inc_q[s]);
      dec_amount = dec_amount + AMOUNT_W'(dec_q[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_q      <= '0;
      dec_q      <= '0;
      inflight_q <= '0;
    end else begin
      inc_q      <= inflight_inc;
      dec_q      <= inflight_dec;
      inflight_q <= inflight_q + INFLIGHT_W'(inc_amount) - INFLIGHT_W'(dec_amount);
    end
  end

  assign table_cfg = '{
          base: {base_high_q, base_low_q, LINE_SHIFT'(0)},
          geom: geom_q,
          req_id: req_id_q,
          enable: enable_q,
          put_enable: put_q,
          delete_enable: delete_q,
          ido_enable: ido_q,
          cache_enable: cache_q,
          flush_gen: flush_gen_q
      };

endmodule
