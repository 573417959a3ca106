# Elaboration checks with Yosys: no unintended latch, combinational loop,
# undriven or multiply driven net. The clock-gate wrapper holds the only
# intended latch. With MACROS=1 the RAM and clock-gate wrappers are read in
# their macro variant (TMX_MACROS) against the port views of the ASAP7
# macros, so that the glue around the macros gets the same checks.
set build $::env(B)
set macros [expr {[info exists ::env(MACROS)] && $::env(MACROS) eq "1"}]

if {$macros} {
  yosys read_slang -D TMX_MACROS --keep-hierarchy --top tmx_top -F rtl/tmx_${build}.f syn/asap7_macros.v
} else {
  yosys read_slang --keep-hierarchy --top tmx_top -F rtl/tmx_${build}.f
}
yosys hierarchy -check -top tmx_top
yosys proc
yosys opt_clean

yosys select -assert-none {t:$*latch*} tmx_cg*/* %d
yosys check -assert

# The macro variant must instantiate macros at all, or it checked the
# behavioral models again
if {$macros} {
  yosys select -assert-min 1 t:fakeram7_* t:fakeregfile_* %u
}
