# The RAM wrappers must map every scratchpad and accumulator bank to a macro:
# LANES*4 scratchpad banks of one or two fakeram7_64x256 and 2*LANES*LANES/2
# accumulator banks of one fakeregfile_128x64 each.
set build $::env(B)
set lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set lanes [expr {$build eq "ship" ? 8 : 2}]
set spm_macros [expr {$build eq "ship" ? 4 * $lanes * 2 : 4 * $lanes}]
set acc_macros [expr {$lanes * $lanes}]

foreach cell {fakeram7_64x256 fakeregfile_128x64} {
  yosys read_liberty -lib $lib/$cell.lib
}
yosys read_liberty -lib [glob $lib/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib*]
yosys read_slang -D TMX_MACROS --keep-hierarchy --top tmx_top -F rtl/tmx_${build}.f \
  --blackboxed-module fakeram7_64x256 --blackboxed-module fakeregfile_128x64 \
  --blackboxed-module ICGx1_ASAP7_75t_R
yosys hierarchy -top tmx_top
yosys flatten
yosys select -assert-count $spm_macros t:fakeram7_64x256
yosys select -assert-count $acc_macros t:fakeregfile_128x64
yosys select -assert-count [expr {$lanes * $lanes}] t:ICGx1_ASAP7_75t_R
