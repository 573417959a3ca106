// Single tmx_lane against the specification's group sums, with random
// pipeline bubbles. Segments of integer steps (signed INT8 and unsigned 8-bit
// operands) alternate with segments of FP8 steps.
module tb_solo_lane #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128,
    parameter integer MULTS  = 32
) (
    input  wire clk,
    input  wire start,
    input  int  steps,
    output reg  done,
    output int  errors,
    output int  checked
);

  `include "tmx_defs.vh"
  `include "tb_lane_fp8.svh"

  localparam integer OP_W = MULTS * DEC_SLOT_W;
  localparam integer SEGMENT = 300;

  reg a_load;
  reg b_load;
  reg mult_load;
  reg align_load;
  reg sum_load;
  reg float_mode;
  reg signed_a;
  reg signed_b;
  reg [OP_W-1:0] a;
  reg [OP_W-1:0] b;
  reg [MULTS*DEC_TERM_W-1:0] a_terms;
  reg [MULTS*DEC_TERM_W-1:0] b_terms;
  wire [GS_LANE_W-1:0] gs;

  tmx_lane #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS)
  ) u_lane (
      .clk       (clk),
      .a_load    (a_load),
      .b_load    (b_load),
      .mult_load (mult_load),
      .align_load(align_load),
      .sum_load  (sum_load),
      .s_float   (float_mode),
      .s_signed_a(signed_a),
      .s_signed_b(signed_b),
      .s_a       (a),
      .s_b       (b),
      .s_a_terms (a_terms),
      .s_b_terms (b_terms),
      .s_a_scale (E8M0_ONE),
      .s_b_scale (E8M0_ONE),
      .m_gs      (gs)
  );

  // Operand value as the specification reads it
  function automatic longint operand(input bit [7:0] value, input bit is_signed);
    if (is_signed) return longint'($signed(value));
    return longint'(value);
  endfunction

  // Integer terms: exponent 0, no specials, random sign bit that integer
  // products must ignore
  function automatic bit [DEC_TERM_W-1:0] term_flags(input bit zero);
    bit [DEC_TERM_W-1:0] flags = '0;
    flags[DT_SIGN] = 1'($urandom);
    flags[DT_ZERO] = zero;
    return flags;
  endfunction

  // FP8 operand bytes: mostly finite with some zeros, now and then anything
  function automatic bit [7:0] fp8_byte(input bit e5m2, input bit any);
    bit [7:0] v = 8'($urandom);
    if ($urandom_range(4) == 0) return {v[7], 7'h00};
    if (any) return v;
    while (e5m2 ? v[6:2] == 5'h1F : v[6:0] == 7'h7F) v = 8'($urandom);
    return v;
  endfunction

  // Expected group sums in flight, index 0 is the step in the operand registers
  bit [GS_W-1:0] expect_pipe[4];
  bit valid_pipe[4];
  bit [7:0] held_a[MULTS];
  bit held_a_zero[MULTS];
  bit held_signed_a;
  bit held_e5m2;
  bit a_loaded;

  initial begin
    done = 0;
    errors = 0;
    checked = 0;
    a_load = 0;
    b_load = 0;
    mult_load = 0;
    align_load = 0;
    sum_load = 0;
    float_mode = 0;
    signed_a = 1;
    signed_b = 1;
    a = '0;
    b = '0;
    a_terms = '0;
    b_terms = '0;
    a_loaded = 0;
    foreach (valid_pipe[s]) valid_pipe[s] = 0;
    wait (start);
    for (int n = 0; n < steps + 8; n++) begin
      @(negedge clk);

      // Check the step whose sum was registered at the last edge
      if (valid_pipe[3]) begin
        automatic bit [GS_LANE_W-1:0] want = '0;
        want[GS_W-1:0] = expect_pipe[3];
        checked++;
        if (gs !== want) begin
          errors++;
          if (errors <= 5)
            $display(
                "solo lane %0d: got spc %0d exp %0d mant %h, want spc %0d exp %0d mant %h",
                MULTS,
                gs[GS_SPC+:GS_SPC_W],
                $signed(
                    gs[GS_EXP+:GS_EXP_W]
                ),
                gs[GS_MANT+:GS_MANT_W],
                want[GS_SPC+:GS_SPC_W],
                $signed(
                    want[GS_EXP+:GS_EXP_W]
                ),
                want[GS_MANT+:GS_MANT_W]
            );
        end
      end
      for (int s = 3; s > 0; s--) begin
        valid_pipe[s]  = valid_pipe[s-1];
        expect_pipe[s] = expect_pipe[s-1];
      end

      // A new segment starts with a fresh A
      if (n % SEGMENT == 0) begin
        float_mode = (n / SEGMENT) % 2 == 1;
        a_loaded   = 0;
      end

      // Next step or a bubble
      mult_load = valid_pipe[1];
      align_load = valid_pipe[2];
      sum_load = valid_pipe[3];
      valid_pipe[0] = 0;
      a_load = 0;
      b_load = 0;
      if (n < steps && $urandom_range(3) != 0) begin
        automatic bit [7:0] b_raw[] = new[MULTS];
        automatic bit [7:0] a_raw[] = new[MULTS];
        automatic bit e5m2_b = 1'($urandom);
        automatic bit any = $urandom_range(3) == 0;
        automatic longint sum = 0;
        automatic bit sb = $urandom_range(3) != 0;
        valid_pipe[0] = 1;
        b_load = 1;
        if (!a_loaded || $urandom_range(2) == 0) begin
          a_loaded = 1;
          a_load = 1;
          held_signed_a = $urandom_range(3) != 0;
          held_e5m2 = 1'($urandom);
          signed_a = float_mode ? 1'b0 : held_signed_a;
          for (int m = 0; m < MULTS; m++) begin
            if (float_mode) begin
              bit [7:0] slot;
              bit [DEC_TERM_W-1:0] term;
              held_a[m] = fp8_byte(held_e5m2, $urandom_range(7) == 0);
              fp8_internal(held_a[m], held_e5m2, slot, term);
              a[DEC_SLOT_W*m+:DEC_SLOT_W] = slot;
              a_terms[DEC_TERM_W*m+:DEC_TERM_W] = term;
            end else begin
              held_a[m] = ($urandom_range(9) == 0) ? 8'h80 : 8'($urandom);
              held_a_zero[m] = $urandom_range(4) == 0;
              a[DEC_SLOT_W*m+:DEC_SLOT_W] = held_a[m];
              a_terms[DEC_TERM_W*m+:DEC_TERM_W] = term_flags(held_a_zero[m]);
            end
          end
        end else begin
          // A slots are not loaded, so the lane must ignore them. The A terms
          // stay, because every B load takes them.
          a = {OP_W{1'b1}} ^ a;
          signed_a = !signed_a;
        end
        signed_b = float_mode ? 1'b0 : sb;
        for (int m = 0; m < MULTS; m++) begin
          if (float_mode) begin
            bit [7:0] slot;
            bit [DEC_TERM_W-1:0] term;
            b_raw[m] = fp8_byte(e5m2_b, any);
            fp8_internal(b_raw[m], e5m2_b, slot, term);
            b[DEC_SLOT_W*m+:DEC_SLOT_W] = slot;
            b_terms[DEC_TERM_W*m+:DEC_TERM_W] = term;
          end else begin
            automatic bit [7:0] value = ($urandom_range(9) == 0) ? 8'h80 : 8'($urandom);
            automatic bit b_zero = $urandom_range(4) == 0;
            b[DEC_SLOT_W*m+:DEC_SLOT_W] = value;
            b_terms[DEC_TERM_W*m+:DEC_TERM_W] = term_flags(b_zero);
            if (!held_a_zero[m] && !b_zero)
              sum += operand(held_a[m], held_signed_a) * operand(value, sb);
          end
        end
        if (float_mode) begin
          for (int m = 0; m < MULTS; m++) a_raw[m] = held_a[m];
          expect_pipe[0] = fp8_group_sum(a_raw, b_raw, held_e5m2 ? FMT_E5M2 : FMT_E4M3,
                                         e5m2_b ? FMT_E5M2 : FMT_E4M3);
        end else begin
          expect_pipe[0] = '0;
          expect_pipe[0][GS_MANT+:GS_MANT_W] = GS_MANT_W'(sum);
        end
      end else begin
        a = OP_W'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        b = ~a;
        b_terms = ~b_terms;
      end
    end
    done = 1;
  end

endmodule
