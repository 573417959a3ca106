+incdir+include
-F lib/tmx_lib.f
-F csr/tmx_csr.f
-F cmd/tmx_cmd.f
-F seq/tmx_seq.f
-F dma/tmx_dma.f
-F spm/tmx_spm.f
-F unpack/tmx_unpack.f
-F array/tmx_array.f
-F acc/tmx_acc.f
-F post/tmx_post.f
-F pmu/tmx_pmu.f
tmx_top.v
