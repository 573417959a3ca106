`verilator_config
// Testbench code widens and narrows integers on purpose
lint_off -rule WIDTHEXPAND -file "*dv/unit/dma/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/dma/*"
lint_off -rule WIDTHEXPAND -file "*dv/sva/tmx_dma_*_sva.sv"
lint_off -rule WIDTHEXPAND -file "*dv/sva/tmx_lib_sva.sv"
