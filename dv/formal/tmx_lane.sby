# A two-multiplier lane against the specification's group sums of the raw
# operand bytes, for every FP8 and FP4 format pair, operand value and scale.
# The values tasks give a new A-load step every cycle, so k-induction proves
# them outright. The first group sum is checked in cycle 6, so the FP8 base
# case (6 cycles, kept short for run time) checks none, and a fault there
# shows as a failed induction rather than a trace. The control task adds
# bubbles, held A rows, half skips and junk inputs on FP4 steps and is
# bounded at 8 cycles, which checks the group sums of the first two steps
# after reset. The same control task on FP8 steps and INT8 values are left
# to simulation, because the solver does not decide them in useful time.
[tasks]
fp8 values
fp4 values
fp4_control control

[options]
values: mode prove
fp4: depth 8
fp8: depth 6
control: mode bmc
control: depth 8

[engines]
smtbmc bitwuzla

[script]
fp8: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=0 -G FORMATS=2 --top tmx_lane_check tmx_compress.v tmx_max.v tmx_lane.v tmx_lane_decode.sv tmx_lane_spec.sv tmx_lane_check.sv
fp4: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=0 -G FORMATS=4 --top tmx_lane_check tmx_compress.v tmx_max.v tmx_lane.v tmx_lane_decode.sv tmx_lane_spec.sv tmx_lane_check.sv
fp4_control: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=1 -G FORMATS=4 --top tmx_lane_check tmx_compress.v tmx_max.v tmx_lane.v tmx_lane_decode.sv tmx_lane_spec.sv tmx_lane_check.sv
prep -top tmx_lane_check
flatten
memory_map
opt -fast

[files]
rtl/include/tmx_defs.vh
rtl/include/tmx_dec.vh
rtl/array/tmx_compress.v
rtl/array/tmx_max.v
rtl/array/tmx_lane.v
dv/formal/tmx_lane_decode.sv
dv/formal/tmx_lane_spec.sv
dv/formal/tmx_lane_check.sv

