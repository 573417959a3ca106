# A two-multiplier lane behind tmx_unpack against the specification's group
# sums of the raw operand bytes, for every INT8, FP8 and FP4 format pair,
# operand value and scale.
#
# The INT8 and FP8 tasks pick a dense or a 2:4 sparse sweep freely each time
# (SPARSE=2). A sparse step of this lane has four A bytes, two kept B bytes
# and their two indices, so the select sees every index pair, equal ones
# included. Sparse FP8 puts each multiplier in a group of its own, and a
# pruned A byte may hold any value, infinities and NaNs included.
#
# The values tasks start a new A sweep every cycle, so k-induction proves
# them outright. The first group sums are checked in cycle 7, so the fp8
# base case (depth 7, kept short for run time) checks none, and a fault
# there shows as a failed induction rather than a trace.
#
# INT8 with the multipliers inside did not finish in 19 minutes, so it is
# proved in two parts. int8_mult shows every multiplier of the lane equal to
# the specification's product of its operand registers in any lane state,
# and int8_mult_quad does the same on a lane with one multiplier of each
# quad position. The int8 tasks then cut the multiplier outputs loose and
# tie each to the specification's product wherever the registers hold the
# step's bytes, which they assert.
#
# The control tasks add bubbles, held A rows, masks and half skips and are
# bounded at 9 cycles, which checks the first two steps after reset. The
# full tasks and int8_mult_quad run outside CI. They take INT8 and FP4 to
# 12 cycles (five steps) and add FP8 at 9.
[tasks]
int8_mult mult
int8_mult_quad mult
int8 values cut
fp8 values
fp4 values
fp4_control control
int8_control control cut
full_int8_control control cut
full_fp4_control control
full_fp8_control control

[options]
mult: mode prove
mult: depth 2
values: mode prove
int8: depth 8
fp8: depth 7
fp4: depth 9
control: mode bmc
control: depth 9
full_int8_control: depth 12
full_fp4_control: depth 12

[engines]
smtbmc bitwuzla

[script]
int8_mult: read_slang -D FORMAL -G MULTS=2 --top tmx_lane_mult tmx_compress.v tmx_max.v tmx_lane.v tmx_lane_spec.sv tmx_lane_mult.sv
int8_mult_quad: read_slang -D FORMAL -G MULTS=4 --top tmx_lane_mult tmx_compress.v tmx_max.v tmx_lane.v tmx_lane_spec.sv tmx_lane_mult.sv
int8: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=0 -G FORMATS=1 -G CUT_INT8=1 -G SPARSE=2 --top tmx_lane_env tmx_compress.v tmx_max.v tmx_lane.v tmx_unpack.v tmx_unpack_line.v tmx_lane_spec.sv tmx_lane_sum_check.sv tmx_lane_env.sv
fp8: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=0 -G FORMATS=2 -G SPARSE=2 --top tmx_lane_env tmx_compress.v tmx_max.v tmx_lane.v tmx_unpack.v tmx_unpack_line.v tmx_lane_spec.sv tmx_lane_sum_check.sv tmx_lane_env.sv
fp4: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=0 -G FORMATS=4 --top tmx_lane_env tmx_compress.v tmx_max.v tmx_lane.v tmx_unpack.v tmx_unpack_line.v tmx_lane_spec.sv tmx_lane_sum_check.sv tmx_lane_env.sv
fp4_control: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=1 -G FORMATS=4 --top tmx_lane_env tmx_compress.v tmx_max.v tmx_lane.v tmx_unpack.v tmx_unpack_line.v tmx_lane_spec.sv tmx_lane_sum_check.sv tmx_lane_env.sv
int8_control: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=1 -G FORMATS=1 -G CUT_INT8=1 -G SPARSE=2 --top tmx_lane_env tmx_compress.v tmx_max.v tmx_lane.v tmx_unpack.v tmx_unpack_line.v tmx_lane_spec.sv tmx_lane_sum_check.sv tmx_lane_env.sv
full_int8_control: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=1 -G FORMATS=1 -G CUT_INT8=1 -G SPARSE=2 --top tmx_lane_env tmx_compress.v tmx_max.v tmx_lane.v tmx_unpack.v tmx_unpack_line.v tmx_lane_spec.sv tmx_lane_sum_check.sv tmx_lane_env.sv
full_fp4_control: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=1 -G FORMATS=4 --top tmx_lane_env tmx_compress.v tmx_max.v tmx_lane.v tmx_unpack.v tmx_unpack_line.v tmx_lane_spec.sv tmx_lane_sum_check.sv tmx_lane_env.sv
full_fp8_control: read_slang -D FORMAL -G MULTS=2 -G FREE_CONTROL=1 -G FORMATS=2 -G SPARSE=2 --top tmx_lane_env tmx_compress.v tmx_max.v tmx_lane.v tmx_unpack.v tmx_unpack_line.v tmx_lane_spec.sv tmx_lane_sum_check.sv tmx_lane_env.sv
mult: prep -top tmx_lane_mult
~mult: prep -top tmx_lane_env
flatten
cut: cutpoint w:u_lane.g_mult*.full
memory_map
opt -fast

[files]
rtl/include/tmx_defs.vh
rtl/include/tmx_dec.vh
rtl/array/tmx_compress.v
rtl/array/tmx_max.v
rtl/array/tmx_lane.v
rtl/unpack/tmx_unpack.v
rtl/unpack/tmx_unpack_line.v
dv/formal/tmx_lane_spec.sv
dv/formal/tmx_lane_mult.sv
dv/formal/tmx_lane_sum_check.sv
dv/formal/tmx_lane_env.sv
