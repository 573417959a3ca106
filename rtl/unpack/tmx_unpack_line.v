// Decodes one 256-bit scratchpad line into the internal row form (INT8).
module tmx_unpack_line (
    line,
    row
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  input wire [LINE_W-1:0] line;
  output wire [DROW_W-1:0] row;

  wire [DEC_TERMS-1:0] term_zero;
  wire [DEC_TERMS-1:0] term_special;

  genvar t, g;
  generate
    // Slots and the terms of 8-bit formats
    for (t = 0; t < DEC_SLOTS; t = t + 1) begin : g_slot
      wire [DEC_SLOT_W-1:0] byte_value = line[DEC_SLOT_W*t+:DEC_SLOT_W];

      assign term_zero[t] = (byte_value == {DEC_SLOT_W{1'b0}});
      assign term_special[t] = 1'b0;
      assign row[DR_SLOT+DEC_SLOT_W*t+:DEC_SLOT_W] = byte_value;
      assign row[DR_TERM+DEC_TERM_W*t+DT_EXP+:DEC_EXP_W] = {DEC_EXP_W{1'b0}};
      assign row[DR_TERM+DEC_TERM_W*t+DT_SIGN] = byte_value[DEC_SLOT_W-1];
      assign row[DR_TERM+DEC_TERM_W*t+DT_ZERO] = term_zero[t];
      assign row[DR_TERM+DEC_TERM_W*t+DT_INF] = 1'b0;
      assign row[DR_TERM+DEC_TERM_W*t+DT_NAN] = 1'b0;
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
