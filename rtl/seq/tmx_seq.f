tmx_seq.v
tmx_seq_load.v
tmx_seq_step.v
