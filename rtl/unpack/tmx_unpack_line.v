// Decodes one 256-bit scratchpad line into the internal row form for any
// operand format, with the row's two E8M0 block scales. Subnormals are
// normalized here so that every significand has its leading one in place,
// and every zero term leaves zero slot bits and zero fields behind its flag.
// The hold mask tells a B column register which nibbles belong to zero terms
// and may keep their old value. On sparse steps a row of A also decodes its
// upper line into terms 32 to 63, and a column of B carries its index bits.
module tmx_unpack_line (
    fmt,
    khalf,
    sparse,
    zero_high,
    line,
    line_high,
    index,
    scale,
    row,
    hold
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  // Row of A (0) or column of B (1), which differ only in the FP16 quad order
  parameter integer COLUMN = 0;

  `include "tmx_defs.vh"

  localparam integer NIBBLE_W = 4;
  localparam integer SIG8_W = 4;
  localparam integer SIG16_W = 11;
  localparam integer HALF_TERMS = 8;
  localparam integer ELEM16_W = 16;
  localparam integer QUAD = 4;

  // Element decode result: {nan, inf, zero, sign, exp, significand}
  localparam integer D8_W = SIG8_W + DEC_EXP_W + 4;
  localparam integer D4_W = NIBBLE_W + DEC_EXP_W + 4;
  localparam integer D16_W = SIG16_W + DEC_EXP_W + 4;

  input wire [FMT_W-1:0] fmt;
  input wire khalf;
  input wire sparse;
  input wire zero_high;
  input wire [LINE_W-1:0] line;
  input wire [LINE_W-1:0] line_high;
  input wire [SPIDX_W-1:0] index;
  input wire [2*E8M0_W-1:0] scale;
  output wire [DROW_W-1:0] row;
  output wire [2*DEC_SLOTS-1:0] hold;

  // Format classes
  wire is_int8 = (fmt == FMT_INT8);
  wire is_e4m3 = (fmt == FMT_E4M3) || (fmt == FMT_MXE4M3);
  wire is_e5m2 = (fmt == FMT_E5M2) || (fmt == FMT_MXE5M2);
  wire is_fp8 = is_e4m3 || is_e5m2;
  wire is_fp4 = (fmt == FMT_FP4) || (fmt == FMT_MXFP4);
  wire is_fp16 = (fmt == FMT_FP16);
  wire is_bf16 = (fmt == FMT_BF16);
  wire is_wide = is_fp16 || is_bf16;
  wire is_mx = (fmt == FMT_MXE4M3) || (fmt == FMT_MXE5M2) || (fmt == FMT_MXFP4);

  // E4M3 or E5M2 byte
  function automatic [D8_W-1:0] decode_fp8;
    input e5m2;
    input [7:0] value;
    reg [SIG8_W-1:0] sig;
    reg [DEC_EXP_W-1:0] exp;
    reg zero;
    reg infinite;
    reg nan;
    begin
      sig = {SIG8_W{1'b0}};
      exp = {DEC_EXP_W{1'b0}};
      zero = (value[6:0] == 7'd0);
      infinite = 1'b0;
      nan = 1'b0;
      if (!e5m2) begin
        nan = (value[6:0] == 7'h7F);
        if (value[6:3] != 4'd0) begin
          sig = {1'b1, value[2:0]};
          exp = {5'd0, value[6:3]} - 9'd7;
        end else if (value[2]) begin
          sig = {value[2:0], 1'b0};
          exp = 9'd0 - 9'd7;
        end else if (value[1]) begin
          sig = {value[1:0], 2'b00};
          exp = 9'd0 - 9'd8;
        end else if (value[0]) begin
          sig = 4'b1000;
          exp = 9'd0 - 9'd9;
        end
      end else begin
        infinite = (value[6:0] == 7'h7C);
        nan = (value[6:2] == 5'h1F) && (value[1:0] != 2'b00);
        if (value[6:2] != 5'd0) begin
          sig = {1'b1, value[1:0], 1'b0};
          exp = {4'd0, value[6:2]} - 9'd15;
        end else if (value[1]) begin
          sig = {value[1:0], 2'b00};
          exp = 9'd0 - 9'd15;
        end else if (value[0]) begin
          sig = 4'b1000;
          exp = 9'd0 - 9'd16;
        end
      end
      decode_fp8 = {nan, infinite, zero, value[7] && !zero, exp, sig};
    end
  endfunction

  // E2M1 nibble. The subnormal 0.5 becomes 1.0 * 2^-1, which the normal
  // formula e - 1 already gives for e = 0.
  function automatic [D4_W-1:0] decode_fp4;
    input [NIBBLE_W-1:0] value;
    reg zero;
    begin
      zero = (value[2:0] == 3'd0);
      if (zero) begin
        decode_fp4 = {3'b001, 1'b0, {DEC_EXP_W{1'b0}}, {NIBBLE_W{1'b0}}};
      end else begin
        decode_fp4 = {
          3'b000, value[3], {7'd0, value[2:1]} - 9'd1, 3'b001, value[0] && (value[2:1] != 2'b00)
        };
      end
    end
  endfunction

  // FP16 or BF16 element. A BF16 significand sits in the low 8 bits with its
  // leading one at bit 7, an FP16 one in all 11 with its leading one at bit 10.
  function automatic [D16_W-1:0] decode_wide;
    input bf16;
    input [ELEM16_W-1:0] value;
    reg [SIG16_W-1:0] sig;
    reg [DEC_EXP_W-1:0] exp;
    reg [3:0] lead;
    reg zero;
    reg infinite;
    reg nan;
    integer b;
    begin
      sig  = {SIG16_W{1'b0}};
      exp  = {DEC_EXP_W{1'b0}};
      lead = 4'd0;
      if (!bf16) begin
        zero = (value[14:0] == 15'd0);
        infinite = (value[14:10] == 5'h1F) && (value[9:0] == 10'd0);
        nan = (value[14:10] == 5'h1F) && (value[9:0] != 10'd0);
        if (value[14:10] != 5'd0) begin
          sig = {1'b1, value[9:0]};
          exp = {4'd0, value[14:10]} - 9'd15;
        end else if (!zero) begin
          for (b = 0; b < 10; b = b + 1) begin
            if (value[b]) begin
              lead = b[3:0];
            end
          end
          sig = {1'b0, value[9:0]} << (4'd10 - lead);
          exp = {5'd0, lead} - 9'd24;
        end
      end else begin
        zero = (value[14:0] == 15'd0);
        infinite = (value[14:7] == 8'hFF) && (value[6:0] == 7'd0);
        nan = (value[14:7] == 8'hFF) && (value[6:0] != 7'd0);
        if (value[14:7] != 8'd0) begin
          sig = {3'b000, 1'b1, value[6:0]};
          exp = {1'b0, value[14:7]} - 9'd127;
        end else if (!zero) begin
          for (b = 0; b < 7; b = b + 1) begin
            if (value[b]) begin
              lead = b[3:0];
            end
          end
          sig = {4'b0000, value[6:0]} << (4'd7 - lead);
          exp = {5'd0, lead} - 9'd133;
        end
      end
      decode_wide = {nan, infinite, zero, value[15] && !zero, exp, sig};
    end
  endfunction

  wire [DEC_TERMS-1:0] term_zero;
  wire [DEC_TERMS-1:0] term_special;
  wire [DEC_SLOTS*D8_W-1:0] fp8;
  wire [DEC_SLOTS*DEC_TERM_W-1:0] high_term;
  wire [DEC_TERMS*D4_W-1:0] fp4;
  wire [HALF_TERMS*D16_W-1:0] wide;

  genvar t, s, g;
  generate
    // Element decoders
    for (s = 0; s < DEC_SLOTS; s = s + 1) begin : g_byte
      assign fp8[D8_W*s+:D8_W] = decode_fp8(is_e5m2, line[DEC_SLOT_W*s+:DEC_SLOT_W]);
    end

    for (t = 0; t < DEC_TERMS; t = t + 1) begin : g_nibble
      assign fp4[D4_W*t+:D4_W] = decode_fp4(line[NIBBLE_W*t+:NIBBLE_W]);
    end

    for (t = 0; t < HALF_TERMS; t = t + 1) begin : g_wide
      wire [ELEM16_W-1:0] element = khalf ?
          line[ELEM16_W*(HALF_TERMS+t)+:ELEM16_W] : line[ELEM16_W*t+:ELEM16_W];

      assign wide[D16_W*t+:D16_W] = decode_wide(is_bf16, element);
    end

    // Term fields. Term t is byte t in 8-bit formats, nibble t in FP4 and
    // element 8h + t of the slice in 16-bit formats.
    for (t = 0; t < DEC_TERMS; t = t + 1) begin : g_term
      reg [DEC_TERM_W-1:0] term;

      always @(*) begin
        term = {{(DEC_TERM_W - DT_ZERO - 1) {1'b0}}, 1'b1, {DT_ZERO{1'b0}}};
        if (is_fp4) begin
          term = fp4[D4_W*t+NIBBLE_W+:DEC_TERM_W];
        end else if (t < DEC_SLOTS && is_int8) begin
          term[DT_ZERO] = (line[DEC_SLOT_W*(t%DEC_SLOTS)+:DEC_SLOT_W] == {DEC_SLOT_W{1'b0}});
        end else if (t < DEC_SLOTS && is_fp8) begin
          term = fp8[D8_W*(t%DEC_SLOTS)+SIG8_W+:DEC_TERM_W];
        end else if (t < HALF_TERMS && is_wide) begin
          term = wide[D16_W*(t%HALF_TERMS)+SIG16_W+:DEC_TERM_W];
        end else if (COLUMN == 0 && t >= DEC_SLOTS && sparse) begin
          term = high_term[DEC_TERM_W*(t%DEC_SLOTS)+:DEC_TERM_W];
        end
      end

      assign row[DR_TERM+DEC_TERM_W*t+:DEC_TERM_W] = term;
      assign term_zero[t] = term[DT_ZERO];
      assign term_special[t] = term[DT_INF] || term[DT_NAN];
    end

    // Multiplier slots and the nibbles each term owns
    for (s = 0; s < DEC_SLOTS; s = s + 1) begin : g_slot
      localparam integer WIDE_TERM = s / QUAD;
      localparam integer QUARTER = s % QUAD;
      // A rows take (lo, lo, hi, hi) and B columns (lo, hi, lo, hi)
      localparam integer HIGH_PART = (COLUMN != 0) ? (QUARTER % 2) : (QUARTER / 2);

      wire [SIG16_W-1:0] wide_sig = wide[D16_W*WIDE_TERM+:SIG16_W];
      wire [DEC_SLOT_W-1:0] fp16_part = (HIGH_PART != 0) ?
          {{(2 * DEC_SLOT_W - SIG16_W) {1'b0}}, wide_sig[SIG16_W-1:DEC_SLOT_W]} :
          wide_sig[DEC_SLOT_W-1:0];
      reg [DEC_SLOT_W-1:0] slot;
      reg [1:0] keep;

      always @(*) begin
        slot = {DEC_SLOT_W{1'b0}};
        keep = 2'b00;
        if (is_int8) begin
          slot = line[DEC_SLOT_W*s+:DEC_SLOT_W];
          keep = {2{term_zero[s]}};
        end else if (is_fp8) begin
          slot = {{(DEC_SLOT_W - SIG8_W) {1'b0}}, fp8[D8_W*s+:SIG8_W]};
          keep = {2{term_zero[s]}};
        end else if (is_fp4) begin
          slot = {fp4[D4_W*(2*s+1)+:NIBBLE_W], fp4[D4_W*(2*s)+:NIBBLE_W]};
          keep = {term_zero[2*s+1], term_zero[2*s]};
        end else if (is_fp16) begin
          slot = fp16_part;
          keep = {2{term_zero[WIDE_TERM]}};
        end else if (is_bf16 && QUARTER == 0) begin
          slot = wide_sig[DEC_SLOT_W-1:0];
          keep = {2{term_zero[WIDE_TERM]}};
        end
      end

      assign row[DR_SLOT+DEC_SLOT_W*s+:DEC_SLOT_W] = slot;
      assign hold[2*s+:2] = keep;
    end

    // Group flags and scales. Group 1 carries a scale only on MXFP4 steps.
    // Sparse INT8 forms one group over all 64 terms of a row, and a sparse
    // FP8 column splits its 32 kept values into two groups of 16.
    for (g = 0; g < DEC_GRP; g = g + 1) begin : g_group
      wire [DEC_GRP_TERMS-1:0] zero = term_zero[DEC_GRP_TERMS*g+:DEC_GRP_TERMS];
      wire [DEC_GRP_TERMS-1:0] special = term_special[DEC_GRP_TERMS*g+:DEC_GRP_TERMS];
      wire [DEC_GRP_TERMS/2-1:0] kept_zero = term_zero[DEC_GRP_TERMS/2*g+:DEC_GRP_TERMS/2];
      wire [DEC_GRP_TERMS/2-1:0] kept_special = term_special[DEC_GRP_TERMS/2*g+:DEC_GRP_TERMS/2];
      wire scaled = is_mx && (g == 0 || is_fp4);
      reg group_zero;
      reg group_special;

      always @(*) begin
        group_zero = &zero;
        group_special = |special;
        if (sparse && is_int8 && COLUMN == 0) begin
          group_zero = (g == 0) ? &term_zero : 1'b1;
          group_special = 1'b0;
        end else if (sparse && is_fp8 && COLUMN != 0) begin
          group_zero = &kept_zero;
          group_special = |kept_special;
        end
      end

      assign row[DR_GRP+DEC_GRP_W*g+DG_ZERO] = group_zero;
      assign row[DR_GRP+DEC_GRP_W*g+DG_SPC] = group_special;
      assign row[DR_GRP+DEC_GRP_W*g+DG_SCALE+:E8M0_W] = scaled ? scale[E8M0_W*g+:E8M0_W] : E8M0_ONE;
    end

    // Upper line of a sparse A row, as zeros when it lies past K. Only the
    // 8-bit formats go sparse, so this decoder has no FP4 or 16-bit path.
    if (COLUMN == 0) begin : g_high
      wire [LINE_W-1:0] high = (sparse && !zero_high) ? line_high : {LINE_W{1'b0}};
      wire [DEC_SLOTS*DEC_SLOT_W-1:0] high_slot;

      for (s = 0; s < DEC_SLOTS; s = s + 1) begin : g_high_byte
        wire [DEC_SLOT_W-1:0] value = high[DEC_SLOT_W*s+:DEC_SLOT_W];
        wire [D8_W-1:0] decoded = decode_fp8(is_e5m2, value);
        reg [DEC_TERM_W-1:0] term;
        reg [DEC_SLOT_W-1:0] slot;

        always @(*) begin
          term = {{(DEC_TERM_W - DT_ZERO - 1) {1'b0}}, 1'b1, {DT_ZERO{1'b0}}};
          slot = {DEC_SLOT_W{1'b0}};
          if (is_int8) begin
            term[DT_ZERO] = (value == {DEC_SLOT_W{1'b0}});
            slot = value;
          end else if (is_fp8) begin
            term = decoded[SIG8_W+:DEC_TERM_W];
            slot = {{(DEC_SLOT_W - SIG8_W) {1'b0}}, decoded[SIG8_W-1:0]};
          end
        end

        assign high_term[DEC_TERM_W*s+:DEC_TERM_W] = term;
        assign high_slot[DEC_SLOT_W*s+:DEC_SLOT_W] = slot;
      end

      assign row[DR_XSLOT+:DEC_SLOTS*DEC_SLOT_W] = high_slot;
      assign row[DR_IDX+:SPIDX_W] = {SPIDX_W{1'b0}};

      wire unused_index = ^index;
    end else begin : g_index
      assign high_term = {DEC_SLOTS * DEC_TERM_W{1'b0}};
      assign row[DR_XSLOT+:DEC_SLOTS*DEC_SLOT_W] = {DEC_SLOTS * DEC_SLOT_W{1'b0}};
      assign row[DR_IDX+:SPIDX_W] = sparse ? index : {SPIDX_W{1'b0}};

      wire unused_high = ^{line_high, zero_high, high_term};
    end
  endgenerate

endmodule
