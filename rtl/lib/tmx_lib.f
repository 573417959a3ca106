tmx_ram_1rw.v
tmx_ram_model_1rw.v
tmx_ram_1r1w.v
tmx_ram_model_1r1w.v
tmx_cg.v
tmx_sync.v
tmx_fifo.v
tmx_fifo_ram.v
