tmx_acc.v
