// Byte extractor that cuts one 32-byte line from a two-beat window, with zeros
// past the end. With nibble set the high half of the last byte is zeroed too,
// for FP4 rows of odd length.
module tmx_dma_rd_shift #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    window,
    offset,
    nbytes,
    nibble,
    line
);

  `include "tmx_defs.vh"

  input wire [2*AXI_DW-1:0] window;
  input wire [6:0] offset;
  input wire [5:0] nbytes;
  input wire nibble;
  output wire [LINE_W-1:0] line;

  // The stages narrow as they go, because only 32 bytes survive the last one
  wire [95*8-1:0] stage6;
  wire [63*8-1:0] stage5;
  wire [47*8-1:0] stage4;
  wire [39*8-1:0] stage3;
  wire [35*8-1:0] stage2;
  wire [33*8-1:0] stage1;
  wire [32*8-1:0] stage0;
  wire [32*8-1:0] keep;

  // Bytes past the 128-byte window read as zero
  assign stage6 = offset[6] ? {248'd0, window[128*8-1:64*8]} : window[95*8-1:0];
  assign stage5 = offset[5] ? stage6[95*8-1:32*8] : stage6[63*8-1:0];
  assign stage4 = offset[4] ? stage5[63*8-1:16*8] : stage5[47*8-1:0];
  assign stage3 = offset[3] ? stage4[47*8-1:8*8] : stage4[39*8-1:0];
  assign stage2 = offset[2] ? stage3[39*8-1:4*8] : stage3[35*8-1:0];
  assign stage1 = offset[1] ? stage2[35*8-1:2*8] : stage2[33*8-1:0];
  assign stage0 = offset[0] ? stage1[33*8-1:1*8] : stage1[32*8-1:0];

  genvar b;
  generate
    for (b = 0; b < 32; b = b + 1) begin : g_mask
      localparam [6:0] COUNT = b + 1;
      wire present = ({1'b0, nbytes} >= COUNT);
      wire spare = nibble && ({1'b0, nbytes} == COUNT);
      assign keep[8*b+:4]   = present ? 4'hf : 4'h0;
      assign keep[8*b+4+:4] = (present && !spare) ? 4'hf : 4'h0;
    end
  endgenerate

  assign line = stage0 & keep;

endmodule
