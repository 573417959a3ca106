# DMA unit testbench: the write path alone, and the whole tmx_dma once its
# read path is in the file list
BUILD ?= build
VERILATOR ?= verilator
OUT := $(BUILD)/unit/dma

VFLAGS := --binary --timing --assert -j 4 --timescale 1ns/1ps --x-assign unique --x-initial unique \
	-Irtl/include -Idv/unit/dma

WR_SRC := dv/unit/dma/tb_dma.vlt rtl/lib/tmx_fifo.v rtl/dma/tmx_dma_wr.v rtl/dma/tmx_dma_wr_pack.v \
	dv/sva/tmx_dma_wr_sva.sv dv/unit/dma/tb_dma_if.sv dv/unit/dma/tb_dma_wr.sv
TB_DEPS := $(wildcard dv/unit/dma/*.svh)

# test:seed pairs
WR_TESTS := wr_directed:1 wr_random:1 wr_random:2 wr_random:3 wr_random:4 \
	wr_slverr:1 wr_decerr:2 wr_slverr_wstall:1 wr_slverr_wstall:2 \
	wr_slverr_b2b:1 wr_decerr_b2b:1 	wr_abort:1 wr_abort:2 wr_abort_wstall:1 wr_abort_wstall:2 wr_reset:1 wr_rate:1

.PHONY: run build-wr

run: $(OUT)/wr/Vtb_dma_wr
	@pass=0; fail=0; \
	for t in $(WR_TESTS); do \
	  name=$${t%%:*}; seed=$${t##*:}; \
	  log=$(OUT)/$$name.$$seed.log; \
	  timeout 600 $(OUT)/wr/Vtb_dma_wr +test=$$name +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $$log 2>&1; \
	  if grep -q "^RESULT PASS" $$log; then pass=$$((pass+1)); echo "PASS $$name seed $$seed"; \
	  else fail=$$((fail+1)); echo "FAIL $$name seed $$seed ($$log)"; grep -m5 "ERROR\|Assertion\|violation\|%Error" $$log; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

$(OUT)/wr/Vtb_dma_wr: $(WR_SRC) $(TB_DEPS)
	@mkdir -p $(OUT)/wr
	$(VERILATOR) $(VFLAGS) --top-module tb_dma_wr --Mdir $(OUT)/wr -o Vtb_dma_wr $(WR_SRC) > $(OUT)/wr/build.log 2>&1 || (tail -30 $(OUT)/wr/build.log; exit 1)
