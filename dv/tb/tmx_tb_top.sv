// Top-level testbench of tmx_top
module tmx_tb_top #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
);
  import tmx_model_pkg::*;
  import tmx_tb_pkg::*;

  bit clk = 1'b0;
  always #5 clk = ~clk;

  tmx_axi_if axi (.clk(clk));
  tmx_axil_if axil (.clk(clk));
  tmx_ctl_if ctl (.clk(clk));

  tmx_top #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) dut (
      .clk           (clk),
      .rst_n         (ctl.rst_n),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_awid    (axi.awid),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awcache (axi.awcache),
      .m_axi_awprot  (axi.awprot),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .m_axi_bid     (axi.bid),
      .m_axi_bresp   (axi.bresp),
      .m_axi_arvalid (axi.arvalid),
      .m_axi_arready (axi.arready),
      .m_axi_arid    (axi.arid),
      .m_axi_araddr  (axi.araddr),
      .m_axi_arlen   (axi.arlen),
      .m_axi_arsize  (axi.arsize),
      .m_axi_arburst (axi.arburst),
      .m_axi_arcache (axi.arcache),
      .m_axi_arprot  (axi.arprot),
      .m_axi_rvalid  (axi.rvalid),
      .m_axi_rready  (axi.rready),
      .m_axi_rid     (axi.rid),
      .m_axi_rdata   (axi.rdata),
      .m_axi_rresp   (axi.rresp),
      .m_axi_rlast   (axi.rlast),
      .irq           (ctl.irq),
      .qreqn         (ctl.qreqn),
      .qacceptn      (ctl.qacceptn),
      .qdeny         (ctl.qdeny),
      .qactive       (ctl.qactive),
      .test_en       (ctl.test_en)
  );

  // Cycle count and watchdog
  longint max_cycles;
  int reset_cycles = 0;

  always @(posedge clk) begin
    ctl.cycle <= ctl.cycle + 1;
    reset_cycles <= ctl.rst_n ? 0 : reset_cycles + 1;
    if (ctl.cycle >= max_cycles) begin
      tmx_report::error($sformatf("watchdog: %0d cycles", max_cycles));
      finish_test();
    end
  end

  // Port rules checked every cycle

  // Outputs while rst_n is low, from the first cycle of reset on
  function automatic void check_reset_outputs(string when);
    if (axil.awready || axil.wready || axil.arready)
      tmx_report::error($sformatf("s_axil ready high %s", when));
    if (axil.bvalid || axil.rvalid) tmx_report::error($sformatf("s_axil response valid %s", when));
    if (axi.arvalid) tmx_report::error($sformatf("m_axi_arvalid high %s", when));
    if (axi.awvalid) tmx_report::error($sformatf("m_axi_awvalid high %s", when));
    if (axi.wvalid) tmx_report::error($sformatf("m_axi_wvalid high %s", when));
    if (axi.rready || axi.bready) tmx_report::error($sformatf("m_axi ready high %s", when));
    if (ctl.irq) tmx_report::error($sformatf("irq high %s", when));
    if (!ctl.qacceptn) tmx_report::error($sformatf("qacceptn low %s", when));
    if (ctl.qdeny) tmx_report::error($sformatf("qdeny high %s", when));
    if ((axil.awvalid || axil.wvalid || axil.arvalid) && !ctl.qactive)
      tmx_report::error($sformatf("qactive low with an AXI-Lite valid %s", when));
  endfunction

  // Power-on: rst_n is low from time 0 and the flops start random
  initial begin
    #1;
    check_reset_outputs("at power-on");
  end

  // A reset that starts after the falling edge is checked before the rising edge that samples it
  always @(negedge ctl.rst_n) begin
    if (!clk && $time > 0) begin
      #1;
      if (!ctl.rst_n && !clk) check_reset_outputs("in the first cycle of reset");
    end
  end

  always @(negedge clk) begin
    if (!ctl.rst_n) begin
      if (reset_cycles == 0) check_reset_outputs("in the first cycle of reset");
      else check_reset_outputs("in reset");
      // BUSY and PENDING are clear once a reset edge has passed
      if (reset_cycles > 0 && !(axil.awvalid || axil.wvalid || axil.arvalid) && ctl.qactive)
        tmx_report::error("qactive high in reset without an AXI-Lite valid");
    end
    if (ctl.rst_n && reset_cycles == 0) begin
      if ((axil.awvalid || axil.wvalid || axil.arvalid) && !ctl.qactive)
        tmx_report::error("qactive low with an AXI-Lite valid");
      if (!axi.bready) tmx_report::error("m_axi_bready low outside reset");
    end
  end

  function automatic void finish_test();
    if (tmx_report::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", tmx_report::errors);
    $finish;
  endfunction

  tmx_env   env;
  tmx_sparse_tests tests;

  initial begin
    string name;
    ctl.rst_n = 1'b0;
    ctl.qreqn = 1'b1;
    ctl.test_en = 1'b0;
    ctl.cycle = 0;
    ctl.resets = 0;
    axi.arready = 1'b0;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.rvalid = 1'b0;
    axi.bvalid = 1'b0;
    axi.rid = '0;
    axi.rdata = '0;
    axi.rresp = '0;
    axi.rlast = 1'b0;
    axi.bid = '0;
    axi.bresp = '0;
    tmx_report::ctl = ctl;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    env = new(LANES, SPM_KB, axi, axil, ctl);
    begin
      string path;
      if ($value$plusargs("VECTORS=%s", path)) env.model.dump_fd = $fopen(path, "w");
    end
    tests = new(env);
    $display("INFO: test %s, LANES %0d, SPM_KB %0d, block %0d, chunk %0d bytes", name, LANES,
             SPM_KB, env.blk, env.chunk_bytes);
    fork
      env.axi.run();
    join_none
    tests.run(name);
    env.cycles(20);
    if (env.model.dump_fd != 0) $fclose(env.model.dump_fd);
    $display("INFO: %0d cycles, %0d reads, %0d writes, peak %0d reads and %0d writes outstanding",
             ctl.cycle, env.axi.reads_seen, env.axi.writes_seen, env.axi.peak_reads,
             env.axi.peak_writes);
    finish_test();
  end
endmodule
