// MULTS bytes of one operand in the decoded row form that a lane takes:
// multiplier slots, term fields and the group scales, as the decoded-row
// layout of the shared definitions lays them out. B_SIDE selects the column
// order of the FP16 quads.
module tmx_lane_decode (
    fmt,
    bytes,
    scales,
    m_slots,
    m_terms,
    m_scales
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  parameter integer MULTS = 2;
  parameter integer B_SIDE = 0;

  `include "tmx_defs.vh"

  input wire [FMT_W-1:0] fmt;
  input wire [8*MULTS-1:0] bytes;
  input wire [2*E8M0_W-1:0] scales;
  output reg [MULTS*DEC_SLOT_W-1:0] m_slots;
  output reg [2*MULTS*DEC_TERM_W-1:0] m_terms;
  output wire [2*E8M0_W-1:0] m_scales;

  wire mx = (fmt == FMT_MXE4M3) || (fmt == FMT_MXE5M2) || (fmt == FMT_MXFP4);

  assign m_scales = mx ? scales : {E8M0_ONE, E8M0_ONE};

  // One floating-point element: term fields and the significand with its
  // leading one at bit frac
  function automatic void unpack_element(input logic [FMT_W-1:0] f, input logic [15:0] bits,
                                         output logic [DEC_TERM_W-1:0] term,
                                         output logic [10:0] sig);
    int ebits, mbits, bias, e, m, top, exp;
    case (f)
      FMT_E4M3, FMT_MXE4M3: begin
        ebits = 4;
        mbits = 3;
        bias  = 7;
      end
      FMT_E5M2, FMT_MXE5M2: begin
        ebits = 5;
        mbits = 2;
        bias  = 15;
      end
      FMT_FP4, FMT_MXFP4: begin
        ebits = 2;
        mbits = 1;
        bias  = 1;
      end
      FMT_FP16: begin
        ebits = 5;
        mbits = 10;
        bias  = 15;
      end
      default: begin
        ebits = 8;
        mbits = 7;
        bias  = 127;
      end
    endcase
    e = int'({16'd0, bits} >> mbits) & ((1 << ebits) - 1);
    m = int'({16'd0, bits}) & ((1 << mbits) - 1);
    term = '0;
    sig = '0;
    exp = 0;
    term[DT_SIGN] = bits[ebits+mbits];
    term[DT_ZERO] = (e == 0) && (m == 0);
    if (f == FMT_E4M3 || f == FMT_MXE4M3) begin
      term[DT_NAN] = (e == 15) && (m == 7);
    end else if (f != FMT_FP4 && f != FMT_MXFP4) begin
      term[DT_INF] = (e == (1 << ebits) - 1) && (m == 0);
      term[DT_NAN] = (e == (1 << ebits) - 1) && (m != 0);
    end
    if (e != 0) begin
      sig = 11'((1 << mbits) + m);
      exp = e - bias;
    end else if (m != 0) begin
      top = 0;
      for (int b = 0; b < 10; b++) if (b < mbits && ((m >> b) & 1) != 0) top = b;
      sig = 11'(m << (mbits - top));
      exp = 1 - bias - (mbits - top);
    end
    term[DT_EXP+:DEC_EXP_W] = DEC_EXP_W'(exp);
  endfunction

  always @* begin
    logic [DEC_TERM_W-1:0] term;
    logic [10:0] sig;
    term = '0;
    sig = '0;
    m_slots = '0;
    m_terms = '0;
    for (int t = 0; t < 2 * MULTS; t++) m_terms[DEC_TERM_W*t+DT_ZERO] = 1'b1;
    case (fmt)
      FMT_INT8: begin
        for (int s = 0; s < MULTS; s++) begin
          m_slots[DEC_SLOT_W*s+:DEC_SLOT_W] = bytes[8*s+:8];
          m_terms[DEC_TERM_W*s+:DEC_TERM_W] = '0;
          m_terms[DEC_TERM_W*s+DT_ZERO] = (bytes[8*s+:8] == 8'h00);
        end
      end
      FMT_FP4, FMT_MXFP4: begin
        for (int t = 0; t < 2 * MULTS; t++) begin
          unpack_element(fmt, {12'd0, bytes[4*t+:4]}, term, sig);
          m_terms[DEC_TERM_W*t+:DEC_TERM_W] = term;
          m_slots[4*t+:4] = {2'b00, sig[1:0]};
        end
      end
      FMT_FP16, FMT_BF16: begin
        // Term t owns slots 4t to 4t+3: A takes (lo, lo, hi, hi) and B
        // (lo, hi, lo, hi), and BF16 uses the first slot only
        for (int s = 0; s < MULTS; s++) begin
          if (s / 4 < MULTS / 4) begin
            unpack_element(fmt, bytes[16*(s/4)+:16], term, sig);
            if (s % 4 == 0) m_terms[DEC_TERM_W*(s/4)+:DEC_TERM_W] = term;
            if (fmt == FMT_BF16) begin
              m_slots[DEC_SLOT_W*s+:DEC_SLOT_W] = (s % 4 == 0) ? sig[7:0] : 8'h00;
            end else if ((B_SIDE == 0) ? (s % 4 >= 2) : (s % 2 == 1)) begin
              m_slots[DEC_SLOT_W*s+:DEC_SLOT_W] = {5'd0, sig[10:8]};
            end else begin
              m_slots[DEC_SLOT_W*s+:DEC_SLOT_W] = sig[7:0];
            end
          end
        end
      end
      default: begin
        for (int s = 0; s < MULTS; s++) begin
          unpack_element(fmt, {8'd0, bytes[8*s+:8]}, term, sig);
          m_terms[DEC_TERM_W*s+:DEC_TERM_W] = term;
          m_slots[DEC_SLOT_W*s+:DEC_SLOT_W] = (fmt == FMT_E5M2 || fmt == FMT_MXE5M2) ?
              {3'd0, sig[3:0], 1'b0} : {4'd0, sig[3:0]};
        end
      end
    endcase
  end

endmodule
