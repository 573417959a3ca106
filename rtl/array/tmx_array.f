tmx_compress.v
tmx_max.v
tmx_lane.v
tmx_array.v
