// Decodes one 256-bit scratchpad line of INT8, E4M3 or E5M2 into the internal
// row form. FP8 subnormals are normalized here, so every non-zero significand
// has its leading one at bit 3.
module tmx_unpack_line (
    fmt,
    line,
    row
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  input wire [FMT_W-1:0] fmt;
  input wire [LINE_W-1:0] line;
  output wire [DROW_W-1:0] row;

  localparam integer SIG_W = 4;

  wire e4m3 = (fmt == FMT_E4M3) || (fmt == FMT_MXE4M3);
  wire e5m2 = (fmt == FMT_E5M2) || (fmt == FMT_MXE5M2);

  wire [DEC_TERMS-1:0] term_zero;
  wire [DEC_TERMS-1:0] term_special;

  genvar t, g;
  generate
    // Slots and the terms of 8-bit formats
    for (t = 0; t < DEC_SLOTS; t = t + 1) begin : g_slot
      wire [DEC_SLOT_W-1:0] byte_value = line[DEC_SLOT_W*t+:DEC_SLOT_W];
      reg [SIG_W-1:0] sig;
      reg [DEC_EXP_W-1:0] exp;
      reg zero;
      reg infinite;
      reg nan;

      always @(*) begin
        sig = {SIG_W{1'b0}};
        exp = {DEC_EXP_W{1'b0}};
        infinite = 1'b0;
        nan = 1'b0;
        zero = (byte_value[DEC_SLOT_W-2:0] == {(DEC_SLOT_W - 1) {1'b0}});
        if (e4m3) begin
          // s eeee mmm, bias 7, S.1111.111 is NaN, no infinity
          nan = (byte_value[6:0] == 7'h7F);
          if (byte_value[6:3] != 4'd0) begin
            sig = {1'b1, byte_value[2:0]};
            exp = {5'd0, byte_value[6:3]} - 9'd7;
          end else if (byte_value[2]) begin
            sig = {byte_value[2:0], 1'b0};
            exp = -9'sd7;
          end else if (byte_value[1]) begin
            sig = {byte_value[1:0], 2'b00};
            exp = -9'sd8;
          end else begin
            sig = {byte_value[0], 3'b000};
            exp = -9'sd9;
          end
        end else if (e5m2) begin
          // s eeeee mm, bias 15, exponent 31 holds infinity and NaN
          infinite = (byte_value[6:0] == 7'h7C);
          nan = (byte_value[6:2] == 5'h1F) && (byte_value[1:0] != 2'b00);
          if (byte_value[6:2] != 5'd0) begin
            sig = {1'b1, byte_value[1:0], 1'b0};
            exp = {4'd0, byte_value[6:2]} - 9'd15;
          end else if (byte_value[1]) begin
            sig = {byte_value[1:0], 2'b00};
            exp = -9'sd15;
          end else begin
            sig = {byte_value[0], 3'b000};
            exp = -9'sd16;
          end
        end else begin
          zero = (byte_value == {DEC_SLOT_W{1'b0}});
        end
      end

      assign term_zero[t] = zero;
      assign term_special[t] = infinite || nan;
      assign row[DR_SLOT+DEC_SLOT_W*t+:DEC_SLOT_W] = (e4m3 || e5m2) ?
          {{(DEC_SLOT_W - SIG_W) {1'b0}}, sig} : byte_value;
      assign row[DR_TERM+DEC_TERM_W*t+DT_EXP+:DEC_EXP_W] = exp;
      assign row[DR_TERM+DEC_TERM_W*t+DT_SIGN] = (e4m3 || e5m2) && byte_value[DEC_SLOT_W-1];
      assign row[DR_TERM+DEC_TERM_W*t+DT_ZERO] = zero;
      assign row[DR_TERM+DEC_TERM_W*t+DT_INF] = infinite;
      assign row[DR_TERM+DEC_TERM_W*t+DT_NAN] = nan;
    end

    // Terms used only by FP4
    for (t = DEC_SLOTS; t < DEC_TERMS; t = t + 1) begin : g_spare
      assign term_zero[t] = 1'b1;
      assign term_special[t] = 1'b0;
      assign row[DR_TERM+DEC_TERM_W*t+:DEC_TERM_W] = {
        {(DEC_TERM_W - DT_ZERO - 1) {1'b0}}, 1'b1, {DT_ZERO{1'b0}}
      };
    end

    // Group flags and scales
    for (g = 0; g < DEC_GRP; g = g + 1) begin : g_group
      wire [DEC_GRP_TERMS-1:0] zero = term_zero[DEC_GRP_TERMS*g+:DEC_GRP_TERMS];
      wire [DEC_GRP_TERMS-1:0] special = term_special[DEC_GRP_TERMS*g+:DEC_GRP_TERMS];

      assign row[DR_GRP+DEC_GRP_W*g+DG_ZERO] = &zero;
      assign row[DR_GRP+DEC_GRP_W*g+DG_SPC] = |special;
      assign row[DR_GRP+DEC_GRP_W*g+DG_SCALE+:E8M0_W] = E8M0_ONE;
    end
  endgenerate

endmodule
