// Testbench classes
package tmx_tb_pkg;
  import tmx_model_pkg::*;

  // Descriptor codes of the interface specification
  localparam int FMT_E5M2 = 2;
  localparam int FMT_FP4 = 3;
  localparam int FMT_MXE4M3 = 4;
  localparam int FMT_MXE5M2 = 5;
  localparam int FMT_MXFP4 = 6;
  localparam int FMT_FP16 = 7;
  localparam int FMT_BF16 = 8;
  localparam int OUT_FP16 = 3;
  localparam int OUT_BF16 = 4;
  localparam int OUT_E4M3 = 5;
  localparam int OUT_E5M2 = 6;
  localparam int OUT_MXE4M3 = 7;
  localparam int OUT_MXE5M2 = 8;
  localparam int OUT_MXFP4 = 9;
  localparam int ACC_FP16 = 2;
  localparam int EXT_BYTES = 64;

  import "DPI-C" function void tmx_cov_zero();
  import "DPI-C" function void tmx_cov_write(string filename);

  `include "tmx_fp.svh"
  `include "tmx_axi_mem.svh"
  `include "tmx_axil_drv.svh"
  `include "tmx_job.svh"
  `include "tmx_env.svh"
  `include "tmx_tests.svh"
  `include "tmx_fp_tests.svh"
endpackage
