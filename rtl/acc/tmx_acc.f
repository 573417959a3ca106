tmx_acc_lane.v
tmx_acc_drain.v
tmx_acc.v
