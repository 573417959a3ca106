tmx_array.v
