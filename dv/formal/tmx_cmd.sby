# ring: ring order of tmx_cmd across errors, aborts and restarts, bounded at
# 16 cycles from reset, layout build
# withdraw: reaches every way a drain withdraws a descriptor-stream request,
# and a fetch after it, within the same 16 cycles
# sparse_decode: the decode of every descriptor with the sparse bit set
# against the same descriptor without it, unbounded (the decode has no state)
[tasks]
ring bounded
withdraw bounded
sparse_decode

[options]
ring: mode bmc
withdraw: mode cover
bounded: depth 16
sparse_decode: mode prove

[engines]
smtbmc yices

[script]
bounded: read_slang -D FORMAL -G LANES=2 -G SPM_KB=16 --top tmx_cmd tmx_cmd.v tmx_cmd_fetch.v tmx_cmd_conv.v tmx_cmd_sig.v tmx_cmd_decode.v tmx_cmd_mul.v tmx_cmd_sva.sv tmx_cmd_env.sv
bounded: prep -top tmx_cmd
sparse_decode: read_slang -D FORMAL -G LANES=2 -G SPM_KB=16 --top tmx_cmd_decode_check tmx_cmd_decode.v tmx_cmd_decode_check.sv
sparse_decode: prep -top tmx_cmd_decode_check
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
dv/formal/tmx_cmd_decode_check.sv
