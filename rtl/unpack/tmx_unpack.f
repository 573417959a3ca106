tmx_unpack.v
