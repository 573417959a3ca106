tmx_seq.v
tmx_seq_load.v
tmx_seq_addr.v
tmx_seq_step.v
tmx_seq_conv.v
