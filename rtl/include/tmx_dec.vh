// Decoded operand rows and columns, tmx_unpack to tmx_array
localparam integer DEC_SLOTS = 32;  // multipliers per lane
localparam integer DEC_SLOT_W = 8;  // multiplier operand bits
localparam integer DEC_TERMS = 64;  // terms per step at most (FP4)
localparam integer DEC_TERM_W = 13;  // exponent 9, sign, zero, inf, nan
localparam integer DEC_GRP = 2;  // groups per step at most
localparam integer DEC_GRP_W = 10;  // all-zero, special, E8M0 scale
localparam integer DROW_W = DEC_SLOTS * DEC_SLOT_W + DEC_TERMS * DEC_TERM_W + DEC_GRP * DEC_GRP_W;

// Cycles from an array input step to its group sums
localparam integer ARRAY_LAT = 3;
