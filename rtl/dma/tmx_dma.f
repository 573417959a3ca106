tmx_dma.v
