# Ping-pong and semaphore safety of tmx_seq by k-induction, both builds.
# The induction step closes over 9 cycles, so depth 12 proves the properties
# with a margin of three cycles. The cover task shows in the layout build that
# the proof's assumptions still let a sparse sweep, a sparse chunk after a
# dense one and the release of both halves happen within 20 cycles.
[tasks]
layout small
ship
cover small

[options]
layout: mode prove
ship: mode prove
cover: mode cover
layout: depth 12
ship: depth 12
cover: depth 20

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -G LANES=2 -G SPM_KB=16 --top tmx_seq tmx_fifo.v tmx_seq.v tmx_seq_load.v tmx_seq_addr.v tmx_seq_step.v tmx_seq_conv.v tmx_seq_sva.sv
ship: read_slang -D FORMAL -G LANES=8 -G SPM_KB=128 --top tmx_seq tmx_fifo.v tmx_seq.v tmx_seq_load.v tmx_seq_addr.v tmx_seq_step.v tmx_seq_conv.v tmx_seq_sva.sv
prep -top tmx_seq
flatten
memory_map
opt -fast

[files]
rtl/include/tmx_defs.vh
rtl/include/tmx_dec.vh
rtl/lib/tmx_fifo.v
rtl/seq/tmx_seq.v
rtl/seq/tmx_seq_load.v
rtl/seq/tmx_seq_addr.v
rtl/seq/tmx_seq_step.v
rtl/seq/tmx_seq_conv.v
dv/sva/tmx_seq_sva.sv
