tmx_cmd.v
tmx_cmd_decode.v
tmx_cmd_mul.v
