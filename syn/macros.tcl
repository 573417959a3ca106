# The RAM wrappers must map every scratchpad and accumulator bank to a macro:
# 4*LANES scratchpad banks of one (layout) or two (shipped) fakeram7_64x256,
# LANES*LANES accumulator banks of one fakeregfile_128x64, and one clock-gate
# cell per lane. The shipped scale store is four RAMs of two fakeram7_128x64
# each, and the layout build's 64x32 scale RAMs stay flops.
set build $::env(B)
set lanes [expr {$build eq "ship" ? 8 : 2}]
set spm_macros [expr {$build eq "ship" ? 4 * $lanes * 2 : 4 * $lanes}]
set acc_macros [expr {$lanes * $lanes}]
set scale_macros [expr {$build eq "ship" ? 8 : 0}]

yosys read_slang -D TMX_MACROS --keep-hierarchy --top tmx_top -F rtl/tmx_${build}.f \
  syn/asap7_macros.v
yosys hierarchy -top tmx_top

# Only instances are counted, so we drop the logic, memories and inner wires
# before flattening, which halves the run time on the shipped build.
yosys delete t:\$* p:* m:* w:* x:* %d
yosys flatten

yosys select -assert-count $spm_macros t:fakeram7_64x256
yosys select -assert-count $acc_macros t:fakeregfile_128x64
yosys select -assert-count $scale_macros t:fakeram7_128x64
yosys select -assert-count [expr {$lanes * $lanes}] t:ICGx1_ASAP7_75t_R
