tmx_dma.v
tmx_dma_rd.v
tmx_dma_rd_arb.v
tmx_dma_rd_stream.v
tmx_dma_rd_agen.v
tmx_dma_rd_align.v
tmx_dma_rd_shift.v
tmx_dma_rd_lbuf.v
tmx_dma_rd_spw.v
tmx_dma_rd_prm.v
tmx_dma_rd_pc.v
tmx_dma_rd_scl.v
tmx_dma_rd_cv.v
tmx_dma_rd_cv_merge.v
tmx_dma_rd_gather.v
tmx_dma_rd_tr.v
tmx_dma_rd_out.v
tmx_dma_rd_xpose.v
tmx_dma_wr.v
tmx_dma_wr_pack.v
