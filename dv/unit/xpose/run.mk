# Transposer unit testbench, shipped and layout sizes
BUILD ?= build
VERILATOR ?= verilator
VJOBS ?= 2
OUT := $(BUILD)/unit/xpose

RTL := dv/model/tmx_load_model_pkg.sv rtl/lib/tmx_fifo.v rtl/dma/tmx_dma_rd_xpose.v
VFLAGS := --binary --timing --assert -j $(VJOBS) --timescale 1ns/1ps --x-assign unique --x-initial unique \
	-Irtl/include --top-module tb_xpose -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

# bench:test:seed
TESTS := unit:stream4:1 unit:stream8:1 unit:stream16:1 unit:mixed:1 unit:mixed:2 \
	unit:ragged4:1 unit:ragged8:1 unit:ragged16:1 unit:natural:1 unit:natural:2 unit:random:1 unit:random:2 unit:random:3 \
	unit:slow_out:1 unit:slow_in:1 unit:flush:1 unit:flush:2 unit:flush:3 unit:reset:1 unit:reset:2 \
	layout:stream4:1 layout:stream8:1 layout:stream16:1 layout:random:4 layout:ragged4:2 layout:natural:3 \
	layout:flush:4

.PHONY: run build

build: $(OUT)/unit/Vtb $(OUT)/layout/Vtb

$(OUT)/unit/Vtb: $(RTL) dv/unit/xpose/tb_xpose.sv rtl/include/tmx_defs.vh
	@mkdir -p $(OUT)/unit
	$(VERILATOR) $(VFLAGS) --Mdir $(OUT)/unit -o Vtb $(RTL) dv/unit/xpose/tb_xpose.sv \
	  > $(OUT)/unit/build.log 2>&1 || { tail -30 $(OUT)/unit/build.log; exit 1; }

$(OUT)/layout/Vtb: $(RTL) dv/unit/xpose/tb_xpose.sv rtl/include/tmx_defs.vh
	@mkdir -p $(OUT)/layout
	$(VERILATOR) $(VFLAGS) -GLANES=2 -GSPM_KB=16 --Mdir $(OUT)/layout -o Vtb $(RTL) \
	  dv/unit/xpose/tb_xpose.sv > $(OUT)/layout/build.log 2>&1 || { tail -30 $(OUT)/layout/build.log; exit 1; }

run: build
	@pass=0; fail=0; \
	for t in $(TESTS); do \
	  bench=$${t%%:*}; rest=$${t#*:}; name=$${rest%%:*}; seed=$${rest##*:}; \
	  log=$(OUT)/$$bench.$$name.$$seed.log; \
	  timeout 300 $(OUT)/$$bench/Vtb +test=$$name +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1; \
	  if [ $$? -eq 124 ]; then echo "wall-clock timeout after 300 s" | tee -a $$log; fi; \
	  if grep -q "^RESULT PASS" $$log; then pass=$$((pass + 1)); echo "PASS xpose $$bench $$name seed $$seed"; \
	  else fail=$$((fail + 1)); echo "FAIL xpose $$bench $$name seed $$seed ($$log)"; grep -m5 "ERROR\|%Error" $$log; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
