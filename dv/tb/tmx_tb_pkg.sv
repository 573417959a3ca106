// Testbench classes
package tmx_tb_pkg;
  import tmx_model_pkg::*;

  // Bytes of the extension record below the parameter records
  localparam int EXT_BYTES = 64;

  import "DPI-C" function void tmx_cov_zero();
  import "DPI-C" function void tmx_cov_write(string filename);

  // The step monitor's probe is read by the utilization tests ahead of its class
  typedef class tmx_energy_probe;

  `include "tmx_fp.svh"
  `include "tmx_axi_mem.svh"
  `include "tmx_axil_drv.svh"
  `include "tmx_job.svh"
  `include "tmx_trans_cov.svh"
  `include "tmx_env.svh"
  `include "tmx_tests.svh"
  `include "tmx_fp_tests.svh"
  `include "tmx_nn_tests.svh"
  `include "tmx_load_tests.svh"
  `include "tmx_energy_tests.svh"
  `include "tmx_tput_tests.svh"
  `include "tmx_ring_tests.svh"
  `include "tmx_sparse_tests.svh"
endpackage
