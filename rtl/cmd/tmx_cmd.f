tmx_cmd.v
tmx_cmd_fetch.v
tmx_cmd_conv.v
tmx_cmd_sig.v
tmx_cmd_decode.v
tmx_cmd_mul.v
