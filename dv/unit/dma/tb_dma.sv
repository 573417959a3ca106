// Whole-unit bench: tmx_dma with its read and write paths
`include "dma_mem.svh"
`include "dma_ref.svh"
`include "dma_store.svh"
`include "dma_load.svh"
`include "dma_tests.svh"
`include "dma_sem.svh"
`include "dma_unit_tests.svh"
`include "dma_xfer_tests.svh"
`include "dma_sparse_tests.svh"

module tb_dma #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
);
  `include "tmx_defs.vh"

  logic clk = 0;
  always #1.25 clk = ~clk;

  tb_dma_if bus (.clk(clk));

  tmx_dma #(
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
      .m_axi_arvalid   (bus.arvalid),
      .m_axi_arready   (bus.arready),
      .m_axi_arid      (bus.arid),
      .m_axi_araddr    (bus.araddr),
      .m_axi_arlen     (bus.arlen),
      .m_axi_arsize    (bus.arsize),
      .m_axi_arburst   (bus.arburst),
      .m_axi_arcache   (bus.arcache),
      .m_axi_arprot    (bus.arprot),
      .m_axi_rvalid    (bus.rvalid),
      .m_axi_rready    (bus.rready),
      .m_axi_rid       (bus.rid),
      .m_axi_rdata     (bus.rdata),
      .m_axi_rresp     (bus.rresp),
      .m_axi_rlast     (bus.rlast),
      .s_dsc_valid     (bus.dsc_valid),
      .s_dsc_ready     (bus.dsc_ready),
      .s_dsc_addr      (bus.dsc_addr),
      .m_dsc_valid     (bus.dsc_rsp_valid),
      .m_dsc_data      (bus.dsc_rsp_data),
      .m_dsc_resp      (bus.dsc_rsp_resp),
      .s_ld_valid      (bus.ld_valid),
      .s_ld_ready      (bus.ld_ready),
      .s_ld_cmd        (bus.ld_cmd),
      .m_ld_bdone_valid(bus.bdone_valid),
      .m_ld_bdone_half (bus.bdone_half),
      .m_ld_agrp_valid (bus.agrp_valid),
      .m_ld_agrp_half  (bus.agrp_half),
      .m_ld_pdone_valid(bus.pdone_valid),
      .m_ld_pdone_par  (bus.pdone_par),
      .m_ld_sdone_valid(bus.sdone_valid),
      .m_ld_sdone_half (bus.sdone_half),
      .m_ld_cdone_valid(bus.cdone_valid),
      .m_spw_valid     (bus.spw_valid),
      .m_spw_ready     (bus.spw_ready),
      .m_spw_half      (bus.spw_half),
      .m_spw_row       (bus.spw_row[4*BLK_W-1:0]),
      .m_spw_slice     (bus.spw_slice[4*SLICE_W-1:0]),
      .m_spw_data      (bus.spw_data),
      .m_ssw_valid     (bus.ssw_valid),
      .m_ssw_ready     (bus.ssw_ready),
      .m_ssw_half      (bus.ssw_half),
      .m_ssw_op        (bus.ssw_op),
      .m_ssw_grp       (bus.ssw_grp[SUB_W-1:0]),
      .m_ssw_slice     (bus.ssw_slice[SLICE_W-1:0]),
      .m_ssw_data      (bus.ssw_data[SCL_LINE_W-1:0]),
      .m_isw_valid     (bus.isw_valid),
      .m_isw_ready     (bus.isw_ready),
      .m_isw_half      (bus.isw_half),
      .m_isw_grp       (bus.isw_grp[SUB_W-1:0]),
      .m_isw_slice     (bus.isw_slice[SSLICE_W-1:0]),
      .m_isw_data      (bus.isw_data[IDX_LINE_W-1:0]),
      .m_pc_valid      (bus.pc_valid),
      .m_pc_ready      (bus.pc_ready),
      .m_pc_row        (bus.pc_row[BLK_W-1:0]),
      .m_pc_line       (bus.pc_line[PC_LINE_W-1:0]),
      .m_pc_c16        (bus.pc_c16),
      .m_pc_data       (bus.pc_data),
      .m_prm_valid     (bus.prm_valid),
      .m_prm_par       (bus.prm_par),
      .m_prm_col       (bus.prm_col[BLK_W-1:0]),
      .m_prm_data      (bus.prm_data),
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

  dma_mem mem;
  dma_store store;
  sem_tests sem;
  dma_load load;
  sparse_tests tests;
  tmx_load_model_pkg::tmx_load_ref #(LANES, SPM_KB) load_model;

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "un_mixed";
    bus.rst_n = 0;
    mem = new(bus);
    store = new(bus, mem, SCMD_W);
    store.sout_bytes = SOUT_BYTES;
    load = new(bus, mem, store, LANES, BLK_W, SLICE_W);
    load_model = new;
    load.reference = new(load_model, mem);
    store.load = load;
    load.slices = SLICES;
    load.sslices = SSLICES;
    load.idx_line_w = IDX_LINE_W;
    load.trace = $test$plusargs("trace");
    tests = new(bus, mem, store, load);
    tests.blk = BLK;
    tests.chunk_bytes = CHUNK_BYTES;
    fork
      mem.run();
      store.run();
      load.run();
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
      "un_mixed": tests.test_mixed(8);
      "un_span": tests.test_span();
      "un_rd_slverr": tests.test_read_error(2'b10);
      "un_rd_decerr": tests.test_read_error(2'b11);
      "un_abort": tests.test_unit_abort();
      "un_two_errors": tests.test_two_errors(0);
      "un_two_errors_rd": tests.test_two_errors(1);
      "un_reset": tests.test_unit_reset();
      "un_scale": tests.test_scale();
      "un_prior": tests.test_prior();
      "un_mx_mixed": tests.test_mx_mixed(8);
      "un_conv": tests.test_conv(10);
      "un_conv_fp4": tests.test_conv(8, 1);
      "un_conv_16": tests.test_conv(8, 4);
      "un_conv_mx": tests.test_conv_mx(10);
      "un_conv_slverr": tests.test_conv_error(2'b10);
      "un_conv_decerr": tests.test_conv_error(2'b11);
      "un_trans": tests.test_trans(12);
      "un_trans_fp4": tests.test_trans(8, 0);
      "un_trans_8": tests.test_trans(8, 1);
      "un_trans_16": tests.test_trans(8, 2);
      "un_trans_rate": tests.test_trans_rate();
      "un_conv_rate": tests.test_conv_rate(64);
      "un_conv_rate_c16": tests.test_conv_rate(16);
      "un_rready": tests.test_rready(0);
      "un_rready_throttled": tests.test_rready(1);
      "un_scale_slverr": tests.test_read_error(2'b10, KIND_SCALE_B);
      "un_scale_trans": tests.test_scale_trans();
      "un_scale_trans_rate": tests.test_scale_trans_rate();
      "un_mx_trans": begin
        tests.trans_b = 1;
        tests.test_mx_mixed(8);
      end
      "un_scale_trans_slverr": begin
        tests.trans_b = 1;
        tests.test_read_error(2'b10, KIND_SCALE_B);
      end
      "un_plane": tests.test_plane();
      "un_plane_mixed": begin
        tests.plane_pct = 60;
        tests.test_mixed(8);
      end
      "un_plane_decerr": begin
        tests.plane_pct = 100;
        tests.test_read_error(2'b11);
      end
      "un_plane_prior_slverr": begin
        tests.plane_pct = 100;
        tests.test_read_error(2'b10, KIND_PRIOR);
      end
      "un_prior_decerr": tests.test_read_error(2'b11, KIND_PRIOR);
      "xf_trans_ragged4": tests.test_trans_ragged(0, 8);
      "xf_trans_ragged8": tests.test_trans_ragged(1, 10);
      "xf_trans_ragged16": tests.test_trans_ragged(2, 10);
      "xf_trans_rready": tests.test_trans_rready(1);
      "xf_trans_rready16": tests.test_trans_rready(2);
      "xf_conv_s2_d2": tests.test_conv_s2_d2();
      "xf_conv_rate_s2": tests.test_conv_rate_s2(64);
      "xf_conv_tap": tests.test_conv_tap(16);
      "sp_index": tests.test_index();
      "sp_index_stall": tests.test_index_stall();
      "sp_index_slverr": tests.test_index_error(2'b10);
      "sp_index_decerr": tests.test_index_error(2'b11);
      "sp_index_abort": tests.test_index_abort();
      "sp_index_rate": tests.test_index_rate();
      "sp_index_reset": tests.test_index_reset();
      default: store.fail({"unknown test ", name});
    endcase
    $display("%s: %0d loads, %0d lines, %0d reports, %0d descriptors, peak %0d reads in flight",
             name, load.loads.size(), load.lines_seen, load.reports, load.dsc_done, mem.peak_reads);
    $display("%s: %0d lines checked against the reference model", name,
             load.reference.lines_checked);
    $display("%s: %0d blocks stored, %0d write bursts, peak %0d writes in flight, %0d stall cycles",
             name, store.dones, mem.write_bursts, mem.peak_writes, store.stall_cycles);
    if (store.errors == 0) $display("RESULT PASS %s", name);
    else $display("RESULT FAIL %s (%0d errors)", name, store.errors);
    $finish;
  end
endmodule
