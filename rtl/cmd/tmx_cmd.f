tmx_cmd.v
tmx_cmd_decode.v
