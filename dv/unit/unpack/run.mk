# Unpack testbench: sparse decode of tmx_unpack against the reference model
BUILD ?= build
VERILATOR ?= verilator
OUT := $(BUILD)/unit/unpack
SEED ?= 7
VJOBS ?= 0
CONFIGS := ship layout
ship_PARAMS := -GLANES=8 -GSPM_KB=128
layout_PARAMS := -GLANES=2 -GSPM_KB=16

RTL := $(addprefix rtl/unpack/,$(shell cat rtl/unpack/tmx_unpack.f))
SVA := dv/sva/tmx_unpack_sva.sv
MODEL ?= dv/model/tmx_model_pkg.sv
TB := $(MODEL) dv/unit/unpack/tb_unpack.sv

VFLAGS := --binary --timing --assert --top-module tb_unpack -Irtl/include \
	--timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-UNUSEDPARAM -j $(VJOBS) \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 rtl/lint/waivers.vlt

.PHONY: run build

build: $(foreach c,$(CONFIGS),$(OUT)/$(c)/Vtb_unpack)

$(OUT)/%/Vtb_unpack: $(RTL) $(SVA) $(TB) rtl/include/tmx_defs.vh rtl/include/tmx_dec.vh
	@mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) $($*_PARAMS) --Mdir $(OUT)/$* -o Vtb_unpack $(RTL) $(SVA) $(TB) \
	  > $(OUT)/$*/build.log 2>&1 || { cat $(OUT)/$*/build.log; exit 1; }

run: build
	@pass=0; fail=0; \
	for c in $(CONFIGS); do \
	  echo "unpack unit tests, $$c build"; \
	  $(OUT)/$$c/Vtb_unpack +verilator+rand+reset+2 +verilator+seed+$(SEED) > $(OUT)/$$c/run.log 2>&1; \
	  rc=$$?; cat $(OUT)/$$c/run.log | grep -v "^- "; \
	  line=$$(grep -E "^[0-9]+ passed, [0-9]+ failed$$" $(OUT)/$$c/run.log | tail -1); \
	  if [ -z "$$line" ]; then fail=$$((fail + 1)); echo "$$c: no summary, run failed"; continue; fi; \
	  p=$${line%% passed*}; f=$${line#*, }; f=$${f%% failed}; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	  if [ $$rc -ne 0 ] && [ $$f -eq 0 ]; then fail=$$((fail + 1)); echo "$$c: exit code $$rc"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
