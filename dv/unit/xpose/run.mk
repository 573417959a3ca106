# Transposer unit testbench
BUILD ?= build
VERILATOR ?= verilator
VJOBS ?= 2
OUT := $(BUILD)/unit/xpose

RTL := rtl/lib/tmx_fifo.v rtl/dma/tmx_dma_rd_xpose.v
VFLAGS := --binary --timing --assert -j $(VJOBS) --timescale 1ns/1ps --x-assign unique --x-initial unique \
	-Irtl/include --top-module tb_xpose -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

# test:seed
TESTS := stream4:1 stream8:1 stream16:1 mixed:1 mixed:2 random:1 random:2 random:3 \
	slow_out:1 slow_in:1 flush:1 flush:2 flush:3 reset:1 reset:2

.PHONY: run build

build: $(OUT)/Vtb

$(OUT)/Vtb: $(RTL) dv/unit/xpose/tb_xpose.sv rtl/include/tmx_defs.vh
	@mkdir -p $(OUT)
	$(VERILATOR) $(VFLAGS) --Mdir $(OUT) -o Vtb $(RTL) dv/unit/xpose/tb_xpose.sv \
	  > $(OUT)/build.log 2>&1 || { tail -30 $(OUT)/build.log; exit 1; }

run: build
	@pass=0; fail=0; \
	for t in $(TESTS); do \
	  name=$${t%%:*}; seed=$${t##*:}; log=$(OUT)/$$name.$$seed.log; \
	  timeout 300 $(OUT)/Vtb +test=$$name +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1; \
	  if [ $$? -eq 124 ]; then echo "wall-clock timeout after 300 s" | tee -a $$log; fi; \
	  if grep -q "^RESULT PASS" $$log; then pass=$$((pass + 1)); echo "PASS xpose $$name seed $$seed"; \
	  else fail=$$((fail + 1)); echo "FAIL xpose $$name seed $$seed ($$log)"; grep -m5 "ERROR\|%Error" $$log; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
