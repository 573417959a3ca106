# Ring order of tmx_cmd across errors, aborts and restarts, bounded at 16
# cycles from reset, layout build
[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G LANES=2 -G SPM_KB=16 --top tmx_cmd tmx_cmd.v tmx_cmd_fetch.v tmx_cmd_conv.v tmx_cmd_sig.v tmx_cmd_decode.v tmx_cmd_mul.v tmx_cmd_sva.sv tmx_cmd_env.sv
prep -top tmx_cmd
flatten
memory_map
opt -fast

[files]
rtl/include/tmx_defs.vh
rtl/include/tmx_dec.vh
rtl/cmd/tmx_cmd.v
rtl/cmd/tmx_cmd_fetch.v
rtl/cmd/tmx_cmd_conv.v
rtl/cmd/tmx_cmd_sig.v
rtl/cmd/tmx_cmd_decode.v
rtl/cmd/tmx_cmd_mul.v
dv/sva/tmx_cmd_sva.sv
dv/formal/tmx_cmd_env.sv
