tmx_seq.v
