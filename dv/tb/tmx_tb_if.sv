// Testbench buses of tmx_top

interface tmx_axi_if (
    input bit clk
);
  logic         awvalid;
  logic         awready;
  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [  3:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         rvalid;
  logic         rready;
  logic [  3:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
endinterface

interface tmx_axil_if (
    input bit clk
);
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
endinterface

interface tmx_ctl_if (
    input bit clk
);
  logic   rst_n;
  logic   irq;
  logic   qreqn;
  logic   qacceptn;
  logic   qdeny;
  logic   qactive;
  logic   test_en;
  longint cycle;
  int     resets;
  longint busy_seen;
endinterface
