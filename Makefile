# Tuloma-MXU build targets
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= $(shell nproc)

BUILDS := ship layout

VFLAGS_COMMON := -Wall -Wno-MULTITOP --top-module tmx_top -Irtl/include rtl/lint/waivers.vlt

.PHONY: all lint lint-verilator lint-slang elab test test-model test-unit test-top test-energy formal mutants synth synth-lane synth-units sta-unit pnr clean

all: lint elab test

# Lint
lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "verilator lint $$b"; \
	  $(VERILATOR) --lint-only $(VFLAGS_COMMON) -F rtl/tmx_$$b.f || exit 1; \
	done

# slang fails on any warning except unused parameters and nets. The shared
# header constants are unused in most modules, and the only unused nets are
# the unused_* sinks that mark deliberately unused bits for Verilator, whose
# -Wall run reports every other unused signal and parameter.
lint-slang:
	@for b in $(BUILDS); do \
	  echo "slang $$b"; \
	  $(SLANG) --top tmx_top -Irtl/include -F rtl/tmx_$$b.f -Weverything -Werror -Wno-unused-parameter -Wno-unused-net \
	    -Wno-unused-but-set-net --quiet || exit 1; \
	done

# Yosys elaboration checks, then the RAM and clock-gate macro mapping
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "yosys elab $$b"; \
	  B=$$b $(YOSYS) -q -l $(BUILD)/elab/$$b.log -c syn/elab.tcl || exit 1; \
	done
	@for b in $(BUILDS); do \
	  echo "yosys macro mapping $$b"; \
	  B=$$b $(YOSYS) -q -l $(BUILD)/elab/$${b}_macros.log -c syn/macros.tcl || exit 1; \
	done

# Tests
# The three parts build their own simulators, so they run side by side
test:
	$(MAKE) -j3 test-model test-unit test-top

# Reference model alone, cross-checked in Python
test-model:
	$(MAKE) -f dv/model/model.mk BUILD=$(BUILD) PYTHON=$(PYTHON) run

# The energy tests in the shipped build, which need a third shipped-size
# simulator; CI runs the same tests on the layout build
test-energy:
	$(MAKE) -f dv/tb/top.mk BUILD=$(BUILD) TEST_LIST=dv/tb/tests_energy.txt

test-unit:
	$(MAKE) -j4 -f dv/unit/unit.mk BUILD=$(BUILD)

test-top:
	$(MAKE) -f dv/tb/top.mk BUILD=$(BUILD)

# SymbiYosys proofs
formal:
	@mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/seq dv/formal/tmx_seq.sby
	sby -f --prefix $(BUILD)/formal/lane dv/formal/tmx_lane.sby

# Mutants of dv/mutants/table.tsv, each on a copy of the sources
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs 4

# OpenROAD flow: synthesis of the shipped build, layout of the layout build
FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(CURDIR)/$(BUILD)/flow NUM_CORES=$(JOBS)

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(FLOW_ARGS) LANES=8 SPM_KB=128 synth

# One shipped-build lane alone, then its slow-corner timing
synth-lane:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(FLOW_ARGS) DESIGN_NAME=tmx_lane DESIGN_NICKNAME=tmx_lane \
	  VERILOG_TOP_PARAMS="LANES 8 SPM_KB 128 MULTS 32" synth
	$(MAKE) sta-unit UNIT=lane

# Every other unit of the shipped build alone, each with its slow-corner timing
SYN_UNITS := csr cmd seq dma spm unpack acc post pmu

synth-units:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for u in $(SYN_UNITS); do \
	  $(MAKE) $(FLOW_ARGS) DESIGN_NAME=tmx_$$u DESIGN_NICKNAME=tmx_$$u \
	    VERILOG_TOP_PARAMS="LANES 8 SPM_KB 128" synth || exit 1; \
	  $(MAKE) sta-unit UNIT=$$u || exit 1; \
	done

# A unit passes when its report has a met worst path and no violated one
sta-unit:
	NETLIST=$(BUILD)/flow/results/asap7/tmx_$(UNIT)/base/1_2_yosys.v TOP=tmx_$(UNIT) \
	  sta -no_splash -exit syn/sta_unit.tcl > $(BUILD)/flow/tmx_$(UNIT)_sta.log
	@grep -q "slack (MET)" $(BUILD)/flow/tmx_$(UNIT)_sta.log && ! grep -q "VIOLATED" $(BUILD)/flow/tmx_$(UNIT)_sta.log \
	  || { echo "tmx_$(UNIT): timing not met, see $(BUILD)/flow/tmx_$(UNIT)_sta.log"; exit 1; }
	@echo "tmx_$(UNIT): $$(grep -m1 '^worst slack' $(BUILD)/flow/tmx_$(UNIT)_sta.log)"

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(FLOW_ARGS) LANES=2 SPM_KB=16

clean:
	rm -rf $(BUILD)
