# The RAM wrappers must map every array of more than 4,096 bits to its ASAP7
# macros, so the macro count of each build is fixed here. Shipped build:
#   fakeram7_64x256     64  scratchpad, 32 banks of two
#   fakeram7_128x64      8  scale store, four RAMs of two
#   fakeregfile_128x64  72  accumulator, one per lane, and the 128-beat
#                           parameter queue of the DMA (eight)
#   fakeregfile_64x64   90  drain buffer (32), DMA beat queues and write
#                           beat buffers (42), scratchpad index store (16)
# The post segment queue stays flops in both builds. Layout build: 8
# scratchpad banks, 4 accumulator banks and 50 register files in the DMA
# queues; its scale RAMs and drain buffer stay flops too. Every lane has one
# clock-gate cell.
set build $::env(B)
if {$build eq "ship"} {
  set expected {fakeram7_64x256 64 fakeram7_128x64 8 fakeregfile_128x64 72 fakeregfile_64x64 90
                ICGx1_ASAP7_75t_R 64}
} else {
  set expected {fakeram7_64x256 8 fakeram7_128x64 0 fakeregfile_128x64 4 fakeregfile_64x64 50
                ICGx1_ASAP7_75t_R 4}
}

yosys read_slang -D TMX_MACROS --keep-hierarchy --top tmx_top -F rtl/tmx_${build}.f \
  syn/asap7_macros.v
yosys hierarchy -top tmx_top

# Only instances are counted, so we drop the logic, memories and inner wires
# before flattening, which halves the run time on the shipped build.
yosys delete t:\$* p:* m:* w:* x:* %d
yosys flatten

foreach {macro count} $expected {
  yosys select -assert-count $count t:$macro
}
