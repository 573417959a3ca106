// Assertions bound to tmx_csr
module tmx_csr_sva (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    port_closed,
    ev_done,
    ev_error,
    ev_abort,
    irq_status,
    irq_enable,
    irq,
    skip_valid,
    skip_count
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  input wire s_axil_awready;
  input wire [AXIL_AW-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  input wire s_axil_wready;
  input wire [AXIL_DW-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  input wire s_axil_arready;
  input wire [AXIL_AW-1:0] s_axil_araddr;
  input wire s_axil_rvalid;
  input wire s_axil_rready;
  input wire [AXIL_DW-1:0] s_axil_rdata;
  input wire [1:0] s_axil_rresp;
  input wire port_closed;
  input wire ev_done;
  input wire ev_error;
  input wire ev_abort;
  input wire [2:0] irq_status;
  input wire [2:0] irq_enable;
  input wire irq;
  input wire skip_valid;
  input wire [7:0] skip_count;

  // Reset holds every handshake output low
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq);

  // Slave side stability
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> s_axil_bresp == AXI_RESP_OKAY);
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid |-> s_axil_rresp == AXI_RESP_OKAY);

  // Master side stability, so a testbench fault shows here first
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready |=>
                   s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // One write and one read at a time, address and data taken together
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready == s_axil_wready);
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awready |-> s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid);
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arready |-> !s_axil_rvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && s_axil_awready |=> s_axil_bvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && s_axil_arready |=> s_axil_rvalid);

  // Closed port
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_closed |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // Interrupt
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));
  assert property (@(posedge clk) disable iff (!rst_n) ev_done |=> irq_status[0]);
  assert property (@(posedge clk) disable iff (!rst_n) ev_error |=> irq_status[1]);
  assert property (@(posedge clk) disable iff (!rst_n) ev_abort |=> irq_status[2]);

  // At most two skipped groups per lane and step (FP4 and sparse FP8)
  assert property (@(posedge clk) disable iff (!rst_n)
                   skip_valid |-> int'(skip_count) <= 2 * NLANE);

endmodule

bind tmx_csr tmx_csr_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_csr_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .port_closed   (port_closed),
    .ev_done       (ev_done),
    .ev_error      (ev_error),
    .ev_abort      (ev_abort),
    .irq_status    (irq_status_reg),
    .irq_enable    (irq_enable_reg),
    .irq           (irq),
    .skip_valid    (skip_valid),
    .skip_count    (skip_count)
);
