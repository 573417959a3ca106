// Testbench classes
package tmx_tb_pkg;
  import tmx_model_pkg::*;

  `include "tmx_axi_mem.svh"
  `include "tmx_axil_drv.svh"
  `include "tmx_job.svh"
  `include "tmx_env.svh"
  `include "tmx_tests.svh"
endpackage
