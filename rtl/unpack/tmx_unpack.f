tmx_unpack_line.v
tmx_unpack.v
