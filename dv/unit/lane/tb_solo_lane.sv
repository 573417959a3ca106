// Single tmx_lane against a plain dot product, with random pipeline bubbles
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

  localparam integer OP_W = MULTS * DEC_SLOT_W;

  reg a_load;
  reg b_load;
  reg mult_load;
  reg align_load;
  reg sum_load;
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
      .s_float   (1'b0),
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

  // Expected sums in flight, index 0 is the step in the operand registers
  longint expect_pipe[4];
  bit valid_pipe[4];
  bit [7:0] held_a[MULTS];
  bit held_a_zero[MULTS];
  bit held_signed_a;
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
        bit [GS_LANE_W-1:0] want;
        want = '0;
        want[GS_MANT+:GS_MANT_W] = GS_MANT_W'(expect_pipe[3]);
        checked++;
        if (gs !== want) begin
          errors++;
          if (errors <= 5)
            $display(
                "solo lane %0d: got %h want %h",
                MULTS,
                gs[GS_MANT+:GS_MANT_W],
                want[GS_MANT+:GS_MANT_W]
            );
        end
      end
      for (int s = 3; s > 0; s--) begin
        valid_pipe[s]  = valid_pipe[s-1];
        expect_pipe[s] = expect_pipe[s-1];
      end

      // Next step or a bubble
      mult_load = valid_pipe[1];
      align_load = valid_pipe[2];
      sum_load = valid_pipe[3];
      valid_pipe[0] = 0;
      a_load = 0;
      b_load = 0;
      if (n < steps && $urandom_range(3) != 0) begin
        automatic longint sum = 0;
        automatic bit sb = $urandom_range(3) != 0;
        valid_pipe[0] = 1;
        b_load = 1;
        signed_b = sb;
        if (!a_loaded || $urandom_range(2) == 0) begin
          a_loaded = 1;
          a_load = 1;
          held_signed_a = $urandom_range(3) != 0;
          signed_a = held_signed_a;
          for (int m = 0; m < MULTS; m++) begin
            held_a[m] = ($urandom_range(9) == 0) ? 8'h80 : 8'($urandom);
            held_a_zero[m] = $urandom_range(4) == 0;
            a[DEC_SLOT_W*m+:DEC_SLOT_W] = held_a[m];
            a_terms[DEC_TERM_W*m+:DEC_TERM_W] = term_flags(held_a_zero[m]);
          end
        end else begin
          a = {OP_W{1'b1}} ^ a;
          a_terms = ~a_terms;
          signed_a = !held_signed_a;
        end
        for (int m = 0; m < MULTS; m++) begin
          automatic bit [7:0] value = ($urandom_range(9) == 0) ? 8'h80 : 8'($urandom);
          automatic bit b_zero = $urandom_range(4) == 0;
          b[DEC_SLOT_W*m+:DEC_SLOT_W] = value;
          b_terms[DEC_TERM_W*m+:DEC_TERM_W] = term_flags(b_zero);
          if (!held_a_zero[m] && !b_zero)
            sum += operand(held_a[m], held_signed_a) * operand(value, sb);
        end
        expect_pipe[0] = sum;
      end else begin
        a = OP_W'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        b = ~a;
        a_terms = ~a_terms;
        b_terms = ~b_terms;
      end
    end
    done = 1;
  end

endmodule
