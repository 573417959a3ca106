tmx_cmd.v
