# Elaboration checks with Yosys: no unintended latch, combinational loop,
# undriven or multiply driven net. The clock-gate wrapper holds the only
# intended latch.
yosys -import
set build $::env(B)

read_slang --top tmx_top -F rtl/tmx_${build}.f
hierarchy -check -top tmx_top
proc
opt_clean

select -assert-none t:\$*latch* tmx_cg/* %d
check -assert
