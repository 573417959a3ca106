// DMA unit signals at shipped-build widths. The layout build connects the low
// bits of the row, slice and column fields.
interface tb_dma_if (
    input logic clk
);
  localparam integer SCMD_W = 171;
  localparam integer LCMD_W = 358;
  localparam integer BLK_W = 7;
  localparam integer SLICE_W = 3;
  localparam integer PARAM_W = 128;
  localparam integer SCL_LINE_W = 128;
  localparam integer SUB_W = 4;
  localparam integer SSLICE_W = 2;
  localparam integer IDX_LINE_W = 512;
  localparam integer PC_LINE_W = 4;
  localparam integer SOUT_W = 32;
  localparam integer SOUT_CNT_W = 3;

  logic rst_n;
  logic flush;

  // AXI4 master
  logic awvalid;
  logic awready;
  logic [3:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [511:0] wdata;
  logic [63:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [3:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [3:0] rid;
  logic [511:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // Descriptor reads
  logic dsc_valid;
  logic dsc_ready;
  logic [39:0] dsc_addr;
  logic dsc_rsp_valid;
  logic [511:0] dsc_rsp_data;
  logic [1:0] dsc_rsp_resp;

  // Loads
  logic ld_valid;
  logic ld_ready;
  logic [LCMD_W-1:0] ld_cmd;
  logic bdone_valid;
  logic bdone_half;
  logic agrp_valid;
  logic agrp_half;
  logic pdone_valid;
  logic pdone_par;
  logic [3:0] spw_valid;
  logic [3:0] spw_ready;
  logic [3:0] spw_half;
  wire [3:0] spw_opb = 4'b1100;
  logic [4*BLK_W-1:0] spw_row;
  logic [4*SLICE_W-1:0] spw_slice;
  logic [1023:0] spw_data;
  logic prm_valid;
  logic prm_par;
  logic [BLK_W-1:0] prm_col;
  logic [PARAM_W-1:0] prm_data;
  logic sdone_valid;
  logic sdone_half;
  logic cdone_valid;
  logic ssw_valid;
  logic ssw_ready;
  logic ssw_half;
  logic ssw_op;
  logic [SUB_W-1:0] ssw_grp;
  logic [SLICE_W-1:0] ssw_slice;
  logic [SCL_LINE_W-1:0] ssw_data;
  logic isw_valid;
  logic isw_ready;
  logic isw_half;
  logic [SUB_W-1:0] isw_grp;
  logic [SSLICE_W-1:0] isw_slice;
  logic [IDX_LINE_W-1:0] isw_data;
  logic pc_valid;
  logic pc_ready;
  logic [BLK_W-1:0] pc_row;
  logic [PC_LINE_W-1:0] pc_line;
  logic pc_c16;
  logic [255:0] pc_data;

  // Stores
  logic st_valid;
  logic st_ready;
  logic [SCMD_W-1:0] st_cmd;
  logic st_done_valid;
  logic [3:0] st_done_job;
  logic out_valid;
  logic out_ready;
  logic [511:0] out_data;
  logic [6:0] out_bytes;
  logic out_last;
  logic sout_valid;
  logic sout_ready;
  logic [SOUT_W-1:0] sout_data;
  logic [SOUT_CNT_W-1:0] sout_count;

  // Semaphore writes
  logic sem_valid;
  logic sem_ready;
  logic [3:0] sem_job;
  logic [39:0] sem_addr;
  logic [31:0] sem_data;
  logic sem_done_valid;

  // Errors and drain
  logic err_valid;
  logic [3:0] err_code;
  logic [3:0] err_job;
  logic [39:0] err_addr;
  logic drain_active;
  logic [3:0] drain_job;
  logic [3:0] oldest_job;
  logic quiet;
endinterface
