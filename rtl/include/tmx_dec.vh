// Decoded operand rows and columns, tmx_unpack to tmx_array
//
// A decoded row holds one 32-byte line of A (or of B, as a column) in three
// parts: the multiplier operand slots, the per-term flags and the per-group
// flags. The layout depends on the operand format of the step.
//
// INT8: slot s carries byte s (term s) in two's complement.
// FP8: slot s carries the significand of term s with its leading one at bit 3
// (1.mmm for E4M3, 1.mm0 for E5M2, subnormals normalized) and zeros above.
// FP4: slot s carries terms 2s (bits 3:0) and 2s+1 (bits 7:4), each nibble a
// significand 1.m with its leading one at nibble bit 1 and zeros above it, so
// group 0 (terms 0 to 31) sits in slots 0 to 15 and group 1 in slots 16 to 31.
// FP16 and BF16: a step takes one half of the slice (T_KHALF), which is the
// eight elements 8h to 8h+7, and term t owns the quad of slots 4t to 4t+3. An
// FP16 significand (11 bits, leading one at bit 10) splits into lo = bits 7:0
// and hi = bits 10:8 (zero-extended). Rows of A carry (lo, lo, hi, hi) in slots
// 4t to 4t+3 and columns of B carry (lo, hi, lo, hi), so multiplier 4t+q forms
// lo*lo, lo*hi, hi*lo and hi*hi with weights 2^0, 2^8, 2^8 and 2^16. A BF16
// significand (8 bits, leading one at bit 7) sits in slot 4t, and slots 4t+1
// to 4t+3 carry zero in both operands. Terms 8 to 63 are flagged zero.
// Slots and terms that a format does not use carry zero and zero flags.
//
// Sparse steps (T_SPARSE, INT8 and the FP8 pairs). A rows carry 64 dense K
// positions, two A lines: term t is position t, its value in slot t for t < 32
// and in extra slot t - 32 (DR_XSLOT) above, laid out as the FP8 or INT8 slot
// of that term. B columns carry the 32 kept values in slots 0 to 31 as terms 0
// to 31 (terms 32 to 63 flagged zero) and the column's 64 index bits in DR_IDX.
// Kept values 2p and 2p+1 belong to the group of four positions 4p to 4p+3,
// and index nibble p gives their positions i0 = bits 1:0 and i1 = bits 3:2, so
// multiplier 2p takes A term 4p + i0 and multiplier 2p + 1 A term 4p + i1.
// INT8 sparse steps form one group (A terms 0 to 63, B terms 0 to 31) and
// FP8 sparse steps two: group 0 is A terms 0 to 31 with B terms 0 to 15
// (multipliers 0 to 15) and group 1 is A terms 32 to 63 with B terms 16 to 31.
// DR_XSLOT is zero in B columns and DR_IDX is zero in A rows.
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
localparam integer DR_XSLOT = DR_GRP + DEC_GRP * DEC_GRP_W;  // sparse A: slot s at DR_XSLOT + DEC_SLOT_W * s
localparam integer DR_IDX = DR_XSLOT + DEC_SLOTS * DEC_SLOT_W;  // sparse B: SPIDX_W index bits
localparam integer DROW_W = DR_IDX + SPIDX_W;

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

// Group fields. Group g covers terms 32g to 32g+31 (terms 0 to 7 for 16-bit
// formats). The special flag is set when a term of the group is an infinity
// or a NaN. The scale is the block's E8M0 byte from the scale store, for
// group 1 only on FP4 steps. Formats without block scales carry the E8M0 value
// 127 (a scale of one), and an unused group is flagged all-zero.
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
// exponent 0. A finite floating-point sum is S * 2^X with S the signed window
// sum of the numerical specification and X = E + 2 - W plus both E8M0 scales
// less 127 each, where E is the largest product exponent among terms with no
// zero operand and W is the window (16 for FP8 and FP4, 32 for FP16 and BF16).
// A group without such a term gives mantissa and exponent 0. A special sum has
// mantissa and exponent 0. Slot 0 is the only group of 8-bit and 16-bit steps.
// On FP4 steps slot 0 is group 0 (terms 0 to 31, lower K) and slot 1 group 1,
// and tmx_acc adds slot 0 first. Slot 1 is an exact zero on other steps.
localparam integer GS_LANE_W = GS_SLOTS * GS_W;

// Cycles from an array input step to its group sums. A lane's clock must be
// enabled from the cycle its step is at the array input through the following
// ARRAY_LAT - 1 cycles.
localparam integer ARRAY_LAT = 4;
