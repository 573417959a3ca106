# Lane unit testbench: tmx_unpack, tmx_array and single tmx_lane instances
BUILD ?= build
VERILATOR ?= verilator
OUT := $(BUILD)/unit/lane
SEED ?= 7
VJOBS ?= 0
CONFIGS := ship layout
ship_PARAMS := -GLANES=8 -GSPM_KB=128
layout_PARAMS := -GLANES=2 -GSPM_KB=16

RTL := rtl/lib/tmx_cg.v \
	$(addprefix rtl/unpack/,$(shell cat rtl/unpack/tmx_unpack.f)) \
	$(addprefix rtl/array/,$(shell cat rtl/array/tmx_array.f))
SVA := dv/sva/tmx_unpack_sva.sv dv/sva/tmx_array_sva.sv
MODEL ?= dv/model/tmx_model_pkg.sv
CHECK := dv/formal/tmx_lane_decode.sv dv/formal/tmx_lane_spec.sv dv/formal/tmx_lane_sum_check.sv dv/formal/tmx_lane_check.sv
TB := $(MODEL) $(CHECK) dv/unit/lane/tb_solo_lane.sv dv/unit/lane/tb_lane.sv
TB_INC := dv/unit/lane/tb_lane_formats.svh

# The C++ is built without optimization. The shipped build then compiles in
# half the time and runs in about a minute.
VFLAGS := --binary --timing --assert --top-module tb_lane -Irtl/include -Idv/unit/lane \
	--timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-UNUSEDPARAM --unroll-count 4 -j $(VJOBS) --output-groups 0 \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 rtl/lint/waivers.vlt

.PHONY: run build

build: $(foreach c,$(CONFIGS),$(OUT)/$(c)/Vtb_lane)

$(OUT)/%/Vtb_lane: $(RTL) $(SVA) $(TB) $(TB_INC) rtl/include/tmx_defs.vh rtl/include/tmx_dec.vh
	@mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) $($*_PARAMS) --Mdir $(OUT)/$* -o Vtb_lane $(RTL) $(SVA) $(TB) \
	  > $(OUT)/$*/build.log 2>&1 || { cat $(OUT)/$*/build.log; exit 1; }

run: build
	@pass=0; fail=0; \
	for c in $(CONFIGS); do \
	  echo "lane unit tests, $$c build"; \
	  $(OUT)/$$c/Vtb_lane +verilator+rand+reset+2 +verilator+seed+$(SEED) > $(OUT)/$$c/run.log 2>&1; \
	  rc=$$?; cat $(OUT)/$$c/run.log | grep -v "^- "; \
	  line=$$(grep -E "^[0-9]+ passed, [0-9]+ failed$$" $(OUT)/$$c/run.log | tail -1); \
	  if [ -z "$$line" ]; then fail=$$((fail + 1)); echo "$$c: no summary, run failed"; continue; fi; \
	  p=$${line%% passed*}; f=$${line#*, }; f=$${f%% failed}; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	  if [ $$rc -ne 0 ] && [ $$f -eq 0 ]; then fail=$$((fail + 1)); echo "$$c: exit code $$rc"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
