`verilator_config
// Toggle points only in the lane array, the accumulator, clock gates and RAM wrappers
coverage_off -file "*rtl/csr/*"
coverage_off -file "*rtl/cmd/*"
coverage_off -file "*rtl/seq/*"
coverage_off -file "*rtl/dma/*"
coverage_off -file "*rtl/spm/*"
coverage_off -file "*rtl/unpack/*"
coverage_off -file "*rtl/pmu/*"
coverage_off -file "*rtl/post/*"
coverage_off -file "*rtl/tmx_top.v"
coverage_off -file "*rtl/lib/tmx_fifo.v"
coverage_off -file "*rtl/lib/tmx_sync.v"
coverage_off -file "*dv/*"
coverage_off -file "*rtl/lib/tmx_ram_model_*"
