tmx_compress.v
tmx_lane.v
tmx_array.v
