# The skip decision and skip count of tmx_array against the zero-group rule
# for any decoded step, dense or 2:4 sparse, on a grid of two by two lanes of
# 32 multipliers. The decision is combinational, so a bounded run past the
# three-cycle skip count covers every step.
[options]
mode bmc
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G LANES=2 -G SPM_KB=16 -G MULTS=32 --top tmx_array_skip_env tmx_cg.v tmx_compress.v tmx_max.v tmx_lane.v tmx_array.v tmx_array_skip_check.sv tmx_array_skip_env.sv
prep -top tmx_array_skip_env
flatten
opt_clean
memory_map
opt -fast

[files]
rtl/include/tmx_defs.vh
rtl/include/tmx_dec.vh
rtl/lib/tmx_cg.v
rtl/array/tmx_compress.v
rtl/array/tmx_max.v
rtl/array/tmx_lane.v
rtl/array/tmx_array.v
dv/formal/tmx_array_skip_check.sv
dv/formal/tmx_array_skip_env.sv
