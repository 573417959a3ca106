# Elaboration checks with Yosys: no unintended latch, combinational loop,
# undriven or multiply driven net. The clock-gate wrapper holds the only
# intended latch.
set build $::env(B)

yosys read_slang --keep-hierarchy --top tmx_top -F rtl/tmx_${build}.f
yosys hierarchy -check -top tmx_top
yosys proc
yosys opt_clean

yosys select -assert-none {t:$*latch*} tmx_cg*/* %d
yosys check -assert
