tmx_acc_lzc.v
tmx_acc_norm.v
tmx_acc_add.v
tmx_acc_half.v
tmx_acc_lane.v
tmx_acc_prior.v
tmx_acc_drain.v
tmx_acc.v
