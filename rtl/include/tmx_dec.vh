// Decoded operand rows and columns, tmx_unpack to tmx_array
//
// A decoded row holds one 32-byte line of A (or of B, as a column) in three
// parts: the multiplier operand slots, the per-term flags and the per-group
// flags. Slot s carries byte s of the line. INT8 slots are two's complement.
// FP8 slots carry the significand with its leading one at bit 3 (1.mmm for
// E4M3, 1.mm0 for E5M2, subnormals normalized) and zeros above. FP4 will put
// the two significands of byte s in the two nibbles of slot s, and a 16-bit
// term t will own the quad of slots 4t to 4t+3.
localparam integer DEC_SLOTS = 32;  // multipliers per lane
localparam integer DEC_SLOT_W = 8;  // multiplier operand bits
localparam integer DEC_TERMS = 64;  // terms per step at most (FP4)
localparam integer DEC_TERM_W = 13;
localparam integer DEC_GRP = 2;  // groups per step at most (FP4)
localparam integer DEC_GRP_TERMS = 32;
localparam integer DEC_GRP_W = 10;

// Row layout
localparam integer DR_SLOT = 0;  // slot s at DR_SLOT + DEC_SLOT_W * s
localparam integer DR_TERM = DR_SLOT + DEC_SLOTS * DEC_SLOT_W;  // term t at DR_TERM + DEC_TERM_W * t
localparam integer DR_GRP = DR_TERM + DEC_TERMS * DEC_TERM_W;  // group g at DR_GRP + DEC_GRP_W * g
localparam integer DROW_W = DR_GRP + DEC_GRP * DEC_GRP_W;

// Term fields. The exponent is unbiased two's complement. INT8 terms carry
// exponent 0 and sign 0, their sign being in the slot. A term with the zero
// flag set contributes nothing, whatever its slot, sign and exponent hold,
// and terms a format does not use are flagged zero.
localparam integer DT_EXP = 0;
localparam integer DEC_EXP_W = 9;
localparam integer DT_SIGN = DT_EXP + DEC_EXP_W;
localparam integer DT_ZERO = DT_SIGN + 1;
localparam integer DT_INF = DT_ZERO + 1;
localparam integer DT_NAN = DT_INF + 1;

// Group fields. Group g covers terms 32g to 32g+31. The special flag is set
// when a term of the group is an infinity or a NaN. Formats without block
// scales carry the E8M0 value 127 (a scale of one), and an unused group is
// flagged all-zero.
localparam integer DG_ZERO = 0;
localparam integer DG_SPC = 1;
localparam integer DG_SCALE = 2;
localparam integer E8M0_W = 8;
localparam [E8M0_W-1:0] E8M0_ONE = 8'd127;
localparam [E8M0_W-1:0] E8M0_NAN = 8'hFF;

// Lane adder tree width, enough for 32 signed 17-bit window products
localparam integer LANE_SUM_W = 24;

// Group sums leave the array with lane l = i * LANES + j, slot s at
// m_gs_data[(l * GS_SLOTS + s) * GS_W +: GS_W]. A lane masked off by the step
// tag, or skipped, delivers an exact zero in both slots. An INT8 sum has
// exponent 0. A finite FP8 sum has exponent E - 14 plus both E8M0 scales less
// 127 each, where E is the largest product exponent among terms with no zero
// operand, and a group without such a term gives mantissa and exponent 0. A
// special sum has mantissa and exponent 0.
localparam integer GS_LANE_W = GS_SLOTS * GS_W;

// Cycles from an array input step to its group sums. A lane's clock must be
// enabled from the cycle its step is at the array input through the following
// ARRAY_LAT - 1 cycles.
localparam integer ARRAY_LAT = 4;
