# Mutant m34 (line_reg of tmx_dma_rd_align reset to all ones, a deliberate
# test fault) against the original by k-induction, for both cutter counts.
# The mutant is made from the original file in the work folder.
[tasks]
pairs2
pairs1

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
exec -- sed -e '0,/\(line_reg[[:space:]]*<=[[:space:]]*{IDX_W{1.b\)0}/s//\11}/' -e 's/^module[[:space:]]tmx_dma_rd_align\b/&_mutant/' tmx_dma_rd_align.v > tmx_dma_rd_align_mutant.v
pairs2: read_slang -D FORMAL -G PAIRS=2 --top tmx_dma_rd_align_equiv tmx_dma_rd_shift.v tmx_dma_rd_align.v tmx_dma_rd_align_mutant.v tmx_dma_rd_align_equiv.sv
pairs1: read_slang -D FORMAL -G PAIRS=1 --top tmx_dma_rd_align_equiv tmx_dma_rd_shift.v tmx_dma_rd_align.v tmx_dma_rd_align_mutant.v tmx_dma_rd_align_equiv.sv
prep -top tmx_dma_rd_align_equiv
flatten
memory_map
opt -fast

[files]
rtl/include/tmx_defs.vh
rtl/include/tmx_dec.vh
rtl/dma/tmx_dma_rd_shift.v
rtl/dma/tmx_dma_rd_align.v
dv/formal/tmx_dma_rd_align_equiv.sv
