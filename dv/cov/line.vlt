`verilator_config
// Line and branch points in the RTL only
coverage_off -file "*dv/*"

// Line coverage counters keep these rotate networks from being split per stage
lint_off -rule UNOPTFLAT -file "*rtl/spm/tmx_spm.v"
lint_off -rule UNOPTFLAT -file "*rtl/dma/tmx_dma_wr_pack.v"
