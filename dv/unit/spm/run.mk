# Scratchpad testbench: dense and sparse chunks with the bound tmx_spm checker.
# The shipped build runs on the ASAP7 macro models, the layout build on the
# behavioral RAM models.
BUILD ?= build
VERILATOR ?= verilator
OUT := $(BUILD)/unit/spm
SEED ?= 7
VJOBS ?= 0
CONFIGS := ship layout
ship_PARAMS := -GLANES=8 -GSPM_KB=128 -DTMX_MACROS $(addprefix dv/macros/,$(shell cat dv/macros/macros.f))
layout_PARAMS := -GLANES=2 -GSPM_KB=16

RTL := rtl/lib/tmx_ram_1rw.v rtl/lib/tmx_ram_model_1rw.v rtl/lib/tmx_ram_1r1w.v rtl/lib/tmx_ram_model_1r1w.v \
	$(addprefix rtl/spm/,$(shell cat rtl/spm/tmx_spm.f))
SVA := dv/sva/tmx_spm_sva.sv
TB := dv/unit/spm/tb_spm.sv

VFLAGS := --binary --timing --assert --top-module tb_spm -Irtl/include \
	--timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-UNUSEDPARAM -j $(VJOBS) \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 rtl/lint/waivers.vlt

.PHONY: run build

build: $(foreach c,$(CONFIGS),$(OUT)/$(c)/Vtb_spm)

$(OUT)/%/Vtb_spm: $(RTL) $(SVA) $(TB) rtl/include/tmx_defs.vh rtl/include/tmx_dec.vh
	@mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) $($*_PARAMS) --Mdir $(OUT)/$* -o Vtb_spm $(RTL) $(SVA) $(TB) \
	  > $(OUT)/$*/build.log 2>&1 || { cat $(OUT)/$*/build.log; exit 1; }

run: build
	@pass=0; fail=0; \
	for c in $(CONFIGS); do \
	  echo "scratchpad unit tests, $$c build"; \
	  $(OUT)/$$c/Vtb_spm +verilator+rand+reset+2 +verilator+seed+$(SEED) > $(OUT)/$$c/run.log 2>&1; \
	  rc=$$?; cat $(OUT)/$$c/run.log | grep -v "^- "; \
	  line=$$(grep -E "^[0-9]+ passed, [0-9]+ failed$$" $(OUT)/$$c/run.log | tail -1); \
	  if [ -z "$$line" ]; then fail=$$((fail + 1)); echo "$$c: no summary, run failed"; continue; fi; \
	  p=$${line%% passed*}; f=$${line#*, }; f=$${f%% failed}; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	  if [ $$rc -ne 0 ] && [ $$f -eq 0 ]; then fail=$$((fail + 1)); echo "$$c: exit code $$rc"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
