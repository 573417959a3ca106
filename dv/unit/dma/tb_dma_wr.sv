// Write-path bench: tmx_dma_wr alone on the testbench memory
`include "dma_mem.svh"
`include "dma_ref.svh"
`include "dma_store.svh"
`include "dma_load.svh"
`include "dma_tests.svh"
`include "dma_sem.svh"

module tb_dma_wr;
  localparam integer LANES = 8;
  localparam integer SPM_KB = 128;
  `include "tmx_defs.vh"

  logic clk = 0;
  always #1.25 clk = ~clk;

  tb_dma_if bus (.clk(clk));

  tmx_dma_wr #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) dut (
      .clk             (clk),
      .rst_n           (bus.rst_n),
      .flush           (bus.flush),
      .sleep           (1'b0),
      .m_axi_awvalid   (bus.awvalid),
      .m_axi_awready   (bus.awready),
      .m_axi_awid      (bus.awid),
      .m_axi_awaddr    (bus.awaddr),
      .m_axi_awlen     (bus.awlen),
      .m_axi_awsize    (bus.awsize),
      .m_axi_awburst   (bus.awburst),
      .m_axi_awcache   (bus.awcache),
      .m_axi_awprot    (bus.awprot),
      .m_axi_wvalid    (bus.wvalid),
      .m_axi_wready    (bus.wready),
      .m_axi_wdata     (bus.wdata),
      .m_axi_wstrb     (bus.wstrb),
      .m_axi_wlast     (bus.wlast),
      .m_axi_bvalid    (bus.bvalid),
      .m_axi_bready    (bus.bready),
      .m_axi_bid       (bus.bid),
      .m_axi_bresp     (bus.bresp),
      .s_st_valid      (bus.st_valid),
      .s_st_ready      (bus.st_ready),
      .s_st_cmd        (bus.st_cmd),
      .m_st_done_valid (bus.st_done_valid),
      .m_st_done_job   (bus.st_done_job),
      .s_out_valid     (bus.out_valid),
      .s_out_ready     (bus.out_ready),
      .s_out_data      (bus.out_data),
      .s_out_bytes     (bus.out_bytes),
      .s_out_last      (bus.out_last),
      .s_sout_valid    (bus.sout_valid),
      .s_sout_ready    (bus.sout_ready),
      .s_sout_data     (bus.sout_data[SOUT_W-1:0]),
      .s_sout_count    (bus.sout_count[SOUT_CNT_W-1:0]),
      .s_sem_valid     (bus.sem_valid),
      .s_sem_ready     (bus.sem_ready),
      .s_sem_job       (bus.sem_job),
      .s_sem_addr      (bus.sem_addr),
      .s_sem_data      (bus.sem_data),
      .m_sem_done_valid(bus.sem_done_valid),
      .m_err_valid     (bus.err_valid),
      .m_err_code      (bus.err_code),
      .m_err_job       (bus.err_job),
      .m_err_addr      (bus.err_addr),
      .drain_active    (bus.drain_active),
      .drain_job       (bus.drain_job),
      .oldest_job      (bus.oldest_job),
      .quiet           (bus.quiet)
  );

  // No read traffic on this bench
  assign bus.arvalid = 1'b0;
  assign bus.rready  = 1'b0;

  dma_mem mem;
  dma_store store;
  sem_tests sem;
  store_tests tests;

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "wr_directed";
    bus.rst_n = 0;
    mem = new(bus);
    store = new(bus, mem, SCMD_W);
    store.sout_bytes = SOUT_BYTES;
    tests = new(bus, mem, store);
    fork
      mem.run();
      store.run();
    join_none
    sem = new(bus, mem, store);
    sem.drive_idle();
    tests.reset_dut(5);
    case (name)
      "sem_basic": sem.test_basic(3);
      "sem_slverr": sem.test_error(2'b10);
      "sem_decerr": sem.test_error(2'b11);
      "sem_abort": sem.test_abort();
      "wr_directed": tests.test_directed();
      "wr_random": tests.test_random(12);
      "wr_tiles": tests.test_tiles();
      "wr_slverr": tests.test_error(2'b10, 0);
      "wr_decerr": tests.test_error(2'b11, 0);
      "wr_slverr_wstall": tests.test_error(2'b10, 1);
      "wr_slverr_b2b": tests.test_error(2'b10, 2);
      "wr_decerr_b2b": tests.test_error(2'b11, 3);
      "wr_abort": tests.test_abort(0);
      "wr_abort_wstall": tests.test_abort(1);
      "wr_reset": tests.test_reset();
      "wr_reset_edge": tests.test_reset_edge(20);
      "wr_rate": tests.test_rate(256, 0);
      "wr_rate_packed": tests.test_rate(256, 1);
      "wr_mx_random": tests.test_mx_random(12);
      "wr_mx_hold": tests.test_mx_hold();
      "wr_mx_order_lead": tests.test_mx_order(1);
      "wr_mx_order_lag": tests.test_mx_order(0);
      "wr_mx_slverr": tests.test_mx_error(2'b10);
      "wr_mx_decerr": tests.test_mx_error(2'b11);
      "wr_mx_abort": tests.test_mx_abort();
      "wr_rate_mx": tests.test_rate(256, 0, 128, 4);
      "wr_rate_mx_span": tests.test_rate(256, 0, 128, 64);
      "wr_rate_mx_packed": tests.test_rate(256, 1, 64, 4);
      default: store.fail({"unknown test ", name});
    endcase
    $display("%s: %0d blocks stored, %0d write bursts, peak %0d writes in flight, %0d stall cycles",
             name, store.dones, mem.write_bursts, mem.peak_writes, store.stall_cycles);
    if (store.errors == 0) $display("RESULT PASS %s", name);
    else $display("RESULT FAIL %s (%0d errors)", name, store.errors);
    $finish;
  end
endmodule
