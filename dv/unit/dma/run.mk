# DMA unit testbench, write path alone and whole unit
BUILD ?= build
VERILATOR ?= verilator
OUT := $(BUILD)/unit/dma
KNOWN := dv/unit/dma/known_failures.txt

VFLAGS := --binary --timing --assert -j 2 --output-groups 0 --timescale 1ns/1ps --x-assign unique --x-initial unique \
	-Irtl/include -Idv/unit/dma
RUN_FLAGS := +verilator+rand+reset+2

TB_DEPS := $(wildcard dv/unit/dma/*.svh) dv/unit/dma/tb_dma_if.sv dv/unit/dma/tb_dma.vlt
WR_SRC := dv/model/tmx_load_model_pkg.sv rtl/lib/tmx_fifo.v rtl/lib/tmx_fifo_ram.v \
	rtl/lib/tmx_ram_1r1w.v rtl/lib/tmx_ram_model_1r1w.v rtl/dma/tmx_dma_wr.v rtl/dma/tmx_dma_wr_pack.v dv/sva/tmx_dma_wr_sva.sv \
	dv/sva/tmx_lib_sva.sv
UNIT_SRC := dv/model/tmx_load_model_pkg.sv $(addprefix rtl/dma/,$(shell cat rtl/dma/tmx_dma.f)) $(wildcard dv/sva/tmx_dma_*_sva.sv) dv/sva/tmx_lib_sva.sv

# bench:test:seed
TESTS := \
	wr:wr_directed:1 wr:wr_tiles:1 wr:wr_tiles:2 wr:wr_random:1 wr:wr_random:2 wr:wr_random:3 wr:wr_random:4 \
	wr:wr_slverr:1 wr:wr_decerr:2 wr:wr_slverr_wstall:1 wr:wr_slverr_wstall:2 \
	wr:wr_slverr_b2b:1 wr:wr_decerr_b2b:1 wr:wr_abort:1 wr:wr_abort:2 \
	wr:wr_abort_wstall:1 wr:wr_abort_wstall:2 wr:wr_reset:1 wr:wr_rate:1 wr:wr_rate_packed:1 \
	unit:un_mixed:1 unit:un_mixed:2 unit:un_mixed:3 unit:un_span:1 \
	unit:un_rd_slverr:1 unit:un_rd_decerr:2 unit:un_abort:1 unit:un_reset:1 \
	unit:un_two_errors:1 unit:un_two_errors:2 unit:un_two_errors_rd:1 unit:un_two_errors_rd:2 \
	unit:wr_directed:1 unit:wr_random:5 unit:wr_slverr_wstall:3 unit:wr_abort:3 unit:wr_rate:1 unit:wr_rate_packed:1 \
	unit:un_scale:1 unit:un_scale:2 unit:un_prior:1 unit:un_prior:2 unit:un_mx_mixed:1 unit:un_mx_mixed:2 \
	unit:un_scale_slverr:1 unit:un_prior_decerr:1 unit:un_rready:1 unit:un_rready_throttled:1 \
	unit:un_rready_throttled:2 \
	wr:wr_mx_random:1 wr:wr_mx_random:2 wr:wr_mx_hold:1 wr:wr_mx_slverr:1 wr:wr_mx_decerr:2 \
	wr:wr_mx_abort:1 wr:wr_rate_mx:1 wr:wr_rate_mx_span:1 wr:wr_rate_mx_packed:1 \
	unit:wr_mx_random:3 unit:wr_mx_slverr:2 unit:wr_rate_mx:1 unit:wr_mx_hold:2 \
	wr:wr_mx_order_lead:1 wr:wr_mx_order_lag:1 unit:wr_mx_order_lead:2 unit:wr_mx_order_lag:2 \
	layout:wr_mx_order_lead:3 layout:wr_mx_order_lag:3 \
	wr:wr_reset_edge:1 unit:wr_reset_edge:2 layout:wr_reset_edge:3 \
	wr:sem_basic:1 wr:sem_basic:2 wr:sem_slverr:1 wr:sem_decerr:2 wr:sem_abort:1 wr:sem_abort:2 \
	wr:sem_abort:3 unit:sem_basic:3 unit:sem_slverr:2 unit:sem_abort:4 layout:sem_basic:4 \
	layout:un_mixed:1 layout:un_span:1 layout:un_rd_slverr:1 layout:un_abort:2 layout:wr_random:6 \
	layout:un_scale:1 layout:un_prior:1 layout:un_mx_mixed:3 layout:wr_mx_random:4 \
	unit:un_conv:1 unit:un_conv:2 unit:un_conv_fp4:1 unit:un_conv_16:1 unit:un_conv_rate:1 \
	unit:un_conv_rate_c16:1 layout:un_conv:1 layout:un_conv:2 layout:un_conv_fp4:2 layout:un_conv_16:2 \
	unit:un_conv_slverr:1 unit:un_conv_decerr:2 layout:un_conv_slverr:3 \
	unit:un_trans:1 unit:un_trans_fp4:1 unit:un_trans_8:1 unit:un_trans_16:1 unit:un_trans_rate:1 \
	layout:un_trans:2 layout:un_trans_fp4:2 layout:un_trans_16:3 layout:un_conv_mx:1 unit:un_conv_mx:2 \
	unit:un_scale_trans:1 unit:un_scale_trans:2 unit:un_mx_trans:1 unit:un_mx_trans:2 \
	unit:un_scale_trans_slverr:1 layout:un_scale_trans:3 layout:un_mx_trans:3 \
	layout:un_scale_trans_slverr:2 unit:un_scale_trans_rate:1 \
	unit:un_plane:1 unit:un_plane:2 unit:un_plane_mixed:1 unit:un_plane_decerr:1 \
	unit:un_plane_prior_slverr:1 layout:un_plane:3 layout:un_plane_mixed:2 layout:un_plane_decerr:2 \
	unit:xf_trans_ragged4:1 unit:xf_trans_ragged8:1 unit:xf_trans_ragged16:1 layout:xf_trans_ragged4:2 \
	layout:xf_trans_ragged8:2 layout:xf_trans_ragged16:2 unit:xf_trans_rready:1 unit:xf_trans_rready16:1 \
	unit:xf_conv_s2_d2:1 layout:xf_conv_s2_d2:2 unit:xf_conv_rate_s2:1 \
	unit:xf_conv_tap:1 unit:xf_conv_tap:2 layout:xf_conv_tap:3 \
	unit:sp_index:1 unit:sp_index:2 layout:sp_index:3 unit:sp_index_stall:1 layout:sp_index_stall:2 \
	unit:sp_index_slverr:1 unit:sp_index_decerr:2 layout:sp_index_slverr:3 unit:sp_index_abort:1 \
	unit:sp_index_abort:2 layout:sp_index_abort:3 unit:sp_index_rate:1 unit:sp_index_reset:1 \
	layout:sp_index_reset:2

.PHONY: run build

build: $(OUT)/wr/Vtb $(OUT)/unit/Vtb $(OUT)/layout/Vtb

run: build
	@pass=0; fail=0; known=0; \
	for t in $(TESTS); do \
	  bench=$${t%%:*}; rest=$${t#*:}; name=$${rest%%:*}; seed=$${rest##*:}; \
	  log=$(OUT)/$$bench.$$name.$$seed.log; \
	  timeout 600 $(OUT)/$$bench/Vtb +test=$$name +verilator+seed+$$seed $(RUN_FLAGS) > $$log 2>&1; \
	  if [ $$? -eq 124 ]; then echo "wall-clock timeout after 600 s" | tee -a $$log; fi; \
	  reason=$$(awk -v n=$$t '$$1 == n {$$1=""; sub(/^ /, ""); print}' $(KNOWN)); \
	  if grep -q "^RESULT PASS" $$log; then pass=$$((pass+1)); echo "PASS $$bench $$name seed $$seed"; \
	    if [ -n "$$reason" ]; then echo "  listed as a known failure but passed"; fi; \
	  elif [ -n "$$reason" ]; then known=$$((known+1)); \
	    echo "KNOWN FAIL $$bench $$name seed $$seed ($$reason)"; \
	  else fail=$$((fail+1)); echo "FAIL $$bench $$name seed $$seed ($$log)"; \
	    grep -m5 "ERROR\|Assertion\|violation\|%Error" $$log; \
	    if [ -n "$(STOP_AT_FAIL)" ]; then break; fi; fi; \
	done; \
	echo "$$pass passed, $$known known failures, $$fail failed"; test $$fail -eq 0

$(OUT)/wr/Vtb: $(WR_SRC) $(TB_DEPS) dv/unit/dma/tb_dma_wr.sv
	@mkdir -p $(OUT)/wr
	$(VERILATOR) $(VFLAGS) --top-module tb_dma_wr --Mdir $(OUT)/wr -o Vtb dv/unit/dma/tb_dma.vlt \
	  $(WR_SRC) dv/unit/dma/tb_dma_if.sv dv/unit/dma/tb_dma_wr.sv > $(OUT)/wr/build.log 2>&1 \
	  || (tail -30 $(OUT)/wr/build.log; exit 1)

$(OUT)/unit/Vtb: $(UNIT_SRC) rtl/lib/tmx_fifo.v $(TB_DEPS) dv/unit/dma/tb_dma.sv
	@mkdir -p $(OUT)/unit
	$(VERILATOR) $(VFLAGS) --top-module tb_dma --Mdir $(OUT)/unit -o Vtb dv/unit/dma/tb_dma.vlt \
	  -F rtl/lib/tmx_lib.f $(UNIT_SRC) dv/unit/dma/tb_dma_if.sv dv/unit/dma/tb_dma.sv \
	  > $(OUT)/unit/build.log 2>&1 || (tail -30 $(OUT)/unit/build.log; exit 1)

# Same bench in the layout build, with the RAM wrappers on the ASAP7 macro models
$(OUT)/layout/Vtb: $(UNIT_SRC) rtl/lib/tmx_fifo.v $(TB_DEPS) dv/unit/dma/tb_dma.sv $(wildcard dv/macros/*)
	@mkdir -p $(OUT)/layout
	$(VERILATOR) $(VFLAGS) --top-module tb_dma -GLANES=2 -GSPM_KB=16 -DTMX_MACROS --Mdir $(OUT)/layout -o Vtb \
	  dv/unit/dma/tb_dma.vlt -F rtl/lib/tmx_lib.f -F dv/macros/macros.f $(UNIT_SRC) dv/unit/dma/tb_dma_if.sv \
	  dv/unit/dma/tb_dma.sv > $(OUT)/layout/build.log 2>&1 || (tail -30 $(OUT)/layout/build.log; exit 1)
