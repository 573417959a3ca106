# Tuloma-MXU build targets
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= $(shell nproc)

BUILDS := ship layout

VFLAGS_COMMON := -Wall -Wno-MULTITOP --top-module tmx_top -Irtl/include rtl/lint/waivers.vlt

.PHONY: all ci lint lint-verilator lint-slang elab test test-model test-unit test-top test-toggle-ship coverage formal formal-full mutants synth synth-block synth-acc sta-block synth-lane synth-units sta-unit gate-x test-netlist pnr clean

all: lint elab test

# Lint
lint: lint-verilator lint-slang

# Lint skips Verilator's DFG peephole pass, a fifth of the shipped build's
# lint time. The pass only simplifies logic, so without it Verilator can
# report more combinational loops, never fewer.
lint-verilator:
	@for b in $(BUILDS); do \
	  echo "verilator lint $$b"; \
	  $(VERILATOR) --lint-only -fno-dfg-peephole $(VFLAGS_COMMON) -F rtl/tmx_$$b.f || exit 1; \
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

# Yosys elaboration checks on the behavioral and the macro variant of the
# RAM and clock-gate wrappers, then the macro mapping. Each Yosys run is
# single-threaded, so the runs of the two builds and two variants go
# ELAB_JOBS at a time, the shipped behavioral check first, which is the
# longest.
ELAB_JOBS ?= 2
ELAB_RUNS := $(BUILDS:%=elab-%) $(BUILDS:%=elab-%-macros)

.PHONY: $(ELAB_RUNS)

elab:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -j$(ELAB_JOBS) $(ELAB_RUNS)

$(BUILDS:%=elab-%): elab-%:
	@echo "yosys elab $*"
	@B=$* $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

$(BUILDS:%=elab-%-macros): elab-%-macros:
	@echo "yosys elab $*, TMX_MACROS"
	@B=$* MACROS=1 $(YOSYS) -q -l $(BUILD)/elab/$*_tmx_macros.log -c syn/elab.tcl
	@echo "yosys macro mapping $*"
	@B=$* $(YOSYS) -q -l $(BUILD)/elab/$*_macros.log -c syn/macros.tcl

# Tests
# The three parts build their own simulators, so they run side by side
test:
	$(MAKE) -j3 test-model test-unit test-top

# Reference model alone, cross-checked in Python, the software header
# checked against the model's register map and encodings, and the test plan
# against the test lists
test-model:
	$(PYTHON) dv/py/check_regs.py
	$(PYTHON) dv/py/check_plan.py
	$(MAKE) -f dv/model/model.mk BUILD=$(BUILD) PYTHON=$(PYTHON) run

UNIT_JOBS ?= $(shell n=$$(nproc); [ $$n -ge 4 ] && echo 4 || echo $$n)

test-unit:
	$(MAKE) -j$(UNIT_JOBS) -f dv/unit/unit.mk BUILD=$(BUILD)

# The shipped toggle simulator takes longer to build than a 2-core CI
# machine can spare within its time limit, so the shipped toggle tests run in
# make test-toggle-ship, outside CI
test-top:
	$(MAKE) -f dv/tb/top.mk BUILD=$(BUILD) SKIP_BUILDS=ship_toggle

test-toggle-ship:
	$(MAKE) -f dv/tb/top.mk BUILD=$(BUILD) TEST_BUILDS=ship_toggle

# The coverage check that make test-top ends with, on the runs of make
# test-top (missing ones are run first), reported in build/tb/cov/report.txt
coverage:
	$(MAKE) -f dv/tb/top.mk BUILD=$(BUILD) PYTHON=$(PYTHON) SKIP_BUILDS=ship_toggle coverage

# SymbiYosys proofs. make formal-full adds the lane tasks that take too
# long for CI.
LANE_TASKS := int8_mult int8 fp8 fp4 fp4_control int8_control
LANE_FULL_TASKS := int8_mult_quad full_int8_control full_fp4_control full_fp8_control

formal:
	@mkdir -p $(BUILD)/formal
	sby -f --prefix $(BUILD)/formal/seq dv/formal/tmx_seq.sby
	sby -f --prefix $(BUILD)/formal/cmd dv/formal/tmx_cmd.sby
	sby -f --prefix $(BUILD)/formal/lane dv/formal/tmx_lane.sby $(LANE_TASKS)
	sby -f --prefix $(BUILD)/formal/align_equiv dv/formal/tmx_dma_rd_align_equiv.sby
	sby -f --prefix $(BUILD)/formal/array_skip dv/formal/tmx_array_skip.sby

formal-full: formal
	sby -f --prefix $(BUILD)/formal/lane dv/formal/tmx_lane.sby $(LANE_FULL_TASKS)

# Mutants of dv/mutants/table.tsv, each on a copy of the sources
MUTANT_JOBS ?= 4

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --share $(BUILD) --jobs $(MUTANT_JOBS)

# The CI command: the five targets side by side, each timed into its own log,
# so the log shows where the time goes. make test holds the longest chain (the
# shipped simulator's build and its tests), so the other four run at a lower
# priority and take the cores that it leaves idle. On two cores all five run
# at one priority, because make test keeps both cores busy for most of the
# run and a mutant proof at the lower priority would pass the mutant runner's
# 1,500-second limit. The mutant runner gets half of the cores, or both on a
# 2-core machine, and each Verilator build compiles on half of them, because
# a shipped-size compiler process takes up to 4 GB.
CI_TARGETS := lint elab test formal mutants
CI_CORES := $(shell nproc)
CI_HALF := $(shell n=$(CI_CORES); [ $$n -ge 4 ] && echo $$((n / 2)) || echo $$n)
CI_VJOBS := $(shell n=$(CI_CORES); [ $$n -ge 4 ] && echo $$((n / 2)) || echo $$n)
CI_NICE := $(shell [ $(CI_CORES) -gt 2 ] && echo 10 || echo 0)

ci:
	@mkdir -p $(BUILD)
	@bash -c 'pids=(); \
	  for target in $(CI_TARGETS); do \
	    ( TIMEFORMAT="$$target: %R s wall, %U s user, %S s sys"; \
	      nice=$(CI_NICE); [ $$target = test ] && nice=0; \
	      time nice -n $$nice $(MAKE) --no-print-directory PYTHON="$(PYTHON)" MUTANT_JOBS=$(CI_HALF) VJOBS=$(CI_VJOBS) $$target \
	        > $(BUILD)/ci_$$target.log 2>&1 ) 2> $(BUILD)/ci_$$target.time & \
	    pids+=($$!); \
	  done; \
	  failed=0; index=0; \
	  for target in $(CI_TARGETS); do \
	    if wait $${pids[$$index]}; then status=passed; else status=FAILED; failed=1; fi; \
	    index=$$((index + 1)); \
	    echo "=== make $$target $$status"; \
	    cat $(BUILD)/ci_$$target.log; \
	  done; \
	  echo "=== time per target (CPU includes every child process)"; \
	  for target in $(CI_TARGETS); do cat $(BUILD)/ci_$$target.time; done; \
	  exit $$failed'

# OpenROAD flow: synthesis of the shipped build, layout of the layout build
, := ,
FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(CURDIR)/$(BUILD)/flow NUM_CORES=$(JOBS)

# Whole-build synthesis, block by block, because the flat shipped build is
# too large for one Yosys run. One lane and one accumulator lane are
# synthesized once for all of their instances, every other unit and the top
# level alone with those left as blackboxes, and OpenSTA times the stitched
# netlists. The shipped build's lanes are timed as a Liberty model of the
# lane netlist, and the lane's own paths on that netlist. Pick the layout
# build with SYN_LANES=2 SYN_SPM_KB=16.
#
# The blocks are independent targets, so make -j3 synth JOBS=1 runs three
# of them side by side, largest first. Each Yosys run is held to SYN_VMEM_KB
# of virtual memory, because the shipped tmx_dma and tmx_post take several
# GB each and the machine is shared.
SYN_LANES ?= 8
SYN_SPM_KB ?= 128
SYN_VMEM_KB ?= 9000000
SYN_LANE_VIEW ?= $(if $(filter 8,$(SYN_LANES)),model,netlist)
SYN_BUILD = l$(SYN_LANES)_s$(SYN_SPM_KB)
SYN_UNITS_TOP := csr cmd seq dma spm unpack array acc post pmu
SYN_BLOCKS := dma post acc lane unpack array spm top cmd seq acc_lane csr pmu
SYN_NETLIST = $(BUILD)/flow/results/asap7/tmx_$(1)_$(SYN_BUILD)/base/1_2_yosys.v
SYN_REPORT = $(BUILD)/flow/synth_$(SYN_BUILD)
SYN_STA_NETLISTS = $(foreach b,$(if $(filter model,$(SYN_LANE_VIEW)),,lane) acc_lane $(SYN_UNITS_TOP) top,$(call SYN_NETLIST,$(b)))
SYN_STA_MODELS = $(if $(filter model,$(SYN_LANE_VIEW)),$(SYN_REPORT)/tmx_lane.lib)
SYN_BLOCK_TARGETS := $(SYN_BLOCKS:%=synth-block-%)
SYN_STA_TARGETS := synth-sta-lane synth-sta-acc-lane synth-sta-top

.PHONY: $(SYN_BLOCK_TARGETS) $(SYN_STA_TARGETS)

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(SYN_REPORT) && mkdir -p $(SYN_REPORT) && date +%s > $(SYN_REPORT)/start
	$(MAKE) $(SYN_BLOCK_TARGETS)
	$(MAKE) $(SYN_STA_TARGETS)
	$(PYTHON) syn/summary.py --lanes $(SYN_LANES) --spm-kb $(SYN_SPM_KB) \
	  --view $(SYN_LANE_VIEW) --logs $(BUILD)/flow/logs/asap7 --blocks $(SYN_BLOCKS) --report $(SYN_REPORT)

$(SYN_BLOCK_TARGETS): synth-block-%:
	$(MAKE) synth-block SYN_BLOCK=$*

synth-sta-lane:
	NETLIST=$(call SYN_NETLIST,lane) TOP=tmx_lane \
	  sta -no_splash -exit syn/sta_unit.tcl > $(SYN_REPORT)/lane_sta.log

synth-sta-acc-lane:
	NETLIST=$(call SYN_NETLIST,acc_lane) TOP=tmx_acc_lane \
	  sta -no_splash -exit syn/sta_unit.tcl > $(SYN_REPORT)/acc_lane_sta.log

synth-sta-top:
	$(if $(SYN_STA_MODELS),NETLIST=$(call SYN_NETLIST,lane) MODEL=$(SYN_STA_MODELS) \
	  sta -no_splash -exit syn/lane_model.tcl > $(SYN_REPORT)/lane_model.log)
	NETLISTS="$(SYN_STA_NETLISTS)" MODELS="$(SYN_STA_MODELS)" \
	  sta -no_splash -exit syn/sta_top.tcl > $(SYN_REPORT)/sta.log

# One block of the whole-build synthesis. Only the netlist is made, because
# the flow's database step cannot link a top level of blackboxes.
synth-block:
	ulimit -v $(SYN_VMEM_KB) && $(MAKE) $(FLOW_ARGS) DESIGN_NAME=tmx_$(SYN_BLOCK) DESIGN_NICKNAME=tmx_$(SYN_BLOCK)_$(SYN_BUILD) \
	  VERILOG_TOP_PARAMS="LANES $(SYN_LANES) SPM_KB $(SYN_SPM_KB)" \
	  SYNTH_BLACKBOXES="$(if $(filter top,$(SYN_BLOCK)),$(SYN_UNITS_TOP:%=tmx_%),$(if $(filter array,$(SYN_BLOCK)),tmx_lane,$(if $(filter acc,$(SYN_BLOCK)),tmx_acc_lane)))" \
	  SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/blackbox.tcl \
	  $(CURDIR)/$(call SYN_NETLIST,$(SYN_BLOCK))

# tmx_acc alone, its accumulator lanes synthesized once and stitched back in
synth-acc:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) synth-block-acc_lane synth-block-acc
	$(MAKE) sta-block SYN_BLOCK=acc

# Slow-corner timing of one block of make synth out of context, with the
# lane or accumulator lane netlist that tmx_array or tmx_acc instantiates.
# The shipped tmx_array takes the lane's Liberty model instead, as in make
# synth, because 64 lane netlists need as much memory as the whole build.
SYN_BLOCK_MODEL = $(if $(and $(filter array,$(SYN_BLOCK)),$(filter model,$(SYN_LANE_VIEW))),$(SYN_REPORT)/tmx_lane.lib)
SYN_BLOCK_PARTS = $(if $(filter array,$(SYN_BLOCK)),$(if $(SYN_BLOCK_MODEL),,lane),$(if $(filter acc,$(SYN_BLOCK)),acc_lane))
SYN_BLOCK_STA = $(BUILD)/flow/tmx_$(SYN_BLOCK)_$(SYN_BUILD)_sta.log

sta-block:
	$(if $(SYN_BLOCK_MODEL),mkdir -p $(SYN_REPORT) && NETLIST=$(call SYN_NETLIST,lane) MODEL=$(SYN_BLOCK_MODEL) \
	  sta -no_splash -exit syn/lane_model.tcl > $(SYN_REPORT)/lane_model.log)
	$(if $(SYN_BLOCK_PARTS),EXTRA_NETLISTS=$(call SYN_NETLIST,$(SYN_BLOCK_PARTS))) \
	  $(if $(SYN_BLOCK_MODEL),MODELS=$(SYN_BLOCK_MODEL)) \
	  NETLIST=$(call SYN_NETLIST,$(SYN_BLOCK)) TOP=tmx_$(SYN_BLOCK) \
	  sta -no_splash -exit syn/sta_unit.tcl > $(SYN_BLOCK_STA)
	@! grep -q "black box" $(SYN_BLOCK_STA) \
	  || { echo "tmx_$(SYN_BLOCK): a module is missing, see $(SYN_BLOCK_STA)"; exit 1; }
	@grep -q "slack (MET)" $(SYN_BLOCK_STA) && ! grep -q "VIOLATED" $(SYN_BLOCK_STA) \
	  || { echo "tmx_$(SYN_BLOCK): timing not met, see $(SYN_BLOCK_STA)"; exit 1; }
	@echo "tmx_$(SYN_BLOCK): $$(grep -m1 '^worst slack' $(SYN_BLOCK_STA))"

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

# Gate-level check from X in Icarus of a block of make synth, the whole
# tmx_top by default, stitched with the netlists of the blocks it holds and
# the macro models. Every register and macro word starts at X, the inputs are
# held at zero through 16 cycles of reset, and for 8 cycles after it every
# control output must be known and every unknown data output must sit on a
# bus whose valid is low. The stock ASAP7 cell models are used, so dv/macros'
# own clock-gate model is left out.
GATE_BLOCK ?= top
GATE_FROM ?= synth
GATE_DIR = $(BUILD)/gate_x/tmx_$(GATE_BLOCK)_$(if $(filter netlist,$(GATE_FROM)),netlist,$(SYN_BUILD))
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GATE_MACROS := $(filter-out %/ICGx1_ASAP7_75t_R.sv,$(addprefix dv/macros/,$(shell cat dv/macros/macros.f)))
GATE_PARTS_top := lane acc_lane $(SYN_UNITS_TOP)
GATE_PARTS_array := lane
GATE_PARTS_acc := acc_lane
GATE_NETLISTS = $(if $(filter netlist,$(GATE_FROM)),$(NETLIST_FILES),\
	$(foreach b,$(GATE_BLOCK) $(GATE_PARTS_$(GATE_BLOCK)),$(call SYN_NETLIST,$(b))))
# GATE_FROM=netlist takes the netlists and RTL units of make test-netlist
GATE_RTL = $(if $(filter netlist,$(GATE_FROM)),$(NETLIST_SOURCES))
GATE_TOP_RTL = $(and $(filter netlist,$(GATE_FROM)),$(if $(filter top,$(NETLIST_BLOCKS)),,rtl))

gate-x:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for n in $(GATE_NETLISTS); do test -f $$n || { echo "no netlist $$n, run make synth first"; exit 1; }; done
	$(PYTHON) dv/netlist/netlist_top.py --netlists $(GATE_NETLISTS) --top tmx_$(GATE_BLOCK) --out $(GATE_DIR) \
	  $(if $(GATE_RTL),--rtl $(GATE_RTL) --lanes 2 --spm-kb 16)
	$(PYTHON) syn/gate_x.py --netlist $(if $(GATE_TOP_RTL),rtl/tmx_top.v --parameters LANES=2$(,)SPM_KB=16,$(GATE_DIR)/netlist.v) \
	  --top tmx_$(GATE_BLOCK) --out $(GATE_DIR)
	/usr/bin/time -f "iverilog %e s, %M KB" iverilog -g2012 -DTMX_MACROS -Irtl/include -o $(GATE_DIR)/sim.vvp -s gate_x_tb \
	  $(GATE_DIR)/gate_x_tb.v -c $(GATE_DIR)/rtl.f $(GATE_DIR)/netlist.v $(GATE_MACROS) $(GATE_CELLS) 2> $(GATE_DIR)/iverilog.log \
	  || { cat $(GATE_DIR)/iverilog.log; exit 1; }
	@tail -n 1 $(GATE_DIR)/iverilog.log
	/usr/bin/time -f "vvp %e s, %M KB" vvp -n $(GATE_DIR)/sim.vvp > $(GATE_DIR)/sim.log 2> $(GATE_DIR)/vvp.log \
	  || { cat $(GATE_DIR)/vvp.log; exit 1; }
	@cat $(GATE_DIR)/vvp.log
	@tail -n 3 $(GATE_DIR)/sim.log | head -n 2
	@grep -q "^gate-x PASS" $(GATE_DIR)/sim.log \
	  || { echo "tmx_$(GATE_BLOCK): gate-level check from X failed, see $(GATE_DIR)/sim.log"; exit 1; }

# Top-level tests on the netlist of the layout build's make synth, outside
# CI. The top-level testbench drives the stitched netlist with the macro
# models and checks it against the reference model as in RTL simulation. The
# RTL checkers of dv/sva and the testbench's own monitors bind to RTL
# internals, so they are left out. Units named in NETLIST_RTL stay RTL, and
# NETLIST_NICK=layout takes the unit netlists of make pnr instead (with an
# RTL tmx_top, since make pnr has none of it).
#
# Verilator spends most of its time inlining cell instances, so by default
# every combinational cell is written as an assign of its stock model's gates
# and every flip-flop as a register bit (NETLIST_CELLS=stock keeps the
# instances). The flip-flops follow dv/netlist/asap7_flops.v, because
# Verilator updates the stock UDP flops before the RTL registers that sample
# them on the same edge. Before the build, cell_check.v compares every
# replaced cell with its stock model in Icarus over all of its input
# patterns.
#
# The simulator's build is held to NETLIST_VMEM_KB per process and
# NETLIST_BUILD_LIMIT seconds, and Verilator's own time and memory are
# written to verilator.time in the netlist folder.
NETLIST_TESTS ?= int8_smoke_layout fp_subnormal_groups
# The netlist's C++ is several times the RTL's, and -O0 compiles it in
# about half the time of -O1 for a slower run of these short tests
NETLIST_CXX_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
NETLIST_TIMEOUT ?= 14400
NETLIST_VMEM_KB ?= 8388608
NETLIST_BUILD_LIMIT ?= 2700
NETLIST_CELLS ?= assign
NETLIST_DIR = $(BUILD)/netlist
NETLIST_NICK ?= l2_s16
NETLIST_RTL ?=
NETLIST_BLOCKS ?= $(filter-out $(NETLIST_RTL),top $(GATE_PARTS_top))
NETLIST_OF = $(BUILD)/flow/results/asap7/tmx_$(1)_$(NETLIST_NICK)/base/1_2_yosys.v
NETLIST_FILES = $(foreach b,$(NETLIST_BLOCKS),$(call NETLIST_OF,$(b)))
NETLIST_SHELL = $(if $(filter top,$(NETLIST_BLOCKS)),--shell)
NETLIST_SOURCES = $(if $(if $(NETLIST_SHELL),$(NETLIST_RTL),rtl),$(shell python3 syn/flist.py rtl/tmx.f))
NETLIST_DUT = -DTMX_MACROS -Wno-SPECIFYIGN -Wno-MODDUP -Wno-UNOPTFLAT -Wno-MULTIDRIVEN \
	$(if $(NETLIST_SHELL),$(NETLIST_DIR)/tmx_top.sv) -F $(NETLIST_DIR)/rtl.f $(NETLIST_DIR)/netlist.v \
	$(GATE_MACROS) dv/netlist/asap7_flops.v $(GATE_CELLS:%=-v %)
NETLIST_TB = dv/model/tmx_model_pkg.sv dv/tb/tmx_tb_if.sv dv/tb/tmx_tb_pkg.sv \
	$(NETLIST_DIR)/tmx_energy_mon.sv dv/tb/tmx_tb_top.sv dv/tb/tmx_cov_dpi.cpp
NETLIST_SIM = $(NETLIST_DIR)/tb/layout/obj/Vtmx_tb_top
NETLIST_MAKE = $(MAKE) -f dv/tb/top.mk BUILD=$(NETLIST_DIR) PYTHON=$(PYTHON) \
	COVERAGE=none TIMEOUT=$(NETLIST_TIMEOUT) DUT_layout="$(NETLIST_DUT)" SVA_SOURCES= TB_SOURCES="$(NETLIST_TB)" \
	CXX_OPT="$(NETLIST_CXX_OPT)"

test-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for n in $(NETLIST_FILES); do test -f $$n || { echo "no netlist $$n, run make synth SYN_LANES=2 SYN_SPM_KB=16 first"; exit 1; }; done
	$(PYTHON) dv/netlist/netlist_top.py --netlists $(NETLIST_FILES) $(NETLIST_SHELL) --lanes 2 --spm-kb 16 \
	  $(if $(NETLIST_SOURCES),--rtl $(NETLIST_SOURCES)) --monitor dv/tb/tmx_energy_mon.sv \
	  --flops dv/netlist/asap7_flops.v $(if $(filter assign,$(NETLIST_CELLS)),--cells $(GATE_CELLS)) --out $(NETLIST_DIR)
	$(if $(filter assign,$(NETLIST_CELLS)),iverilog -g2012 -s cell_check -o $(NETLIST_DIR)/cell_check.vvp $(NETLIST_DIR)/cell_check.v $(GATE_CELLS) \
	  && vvp -n $(NETLIST_DIR)/cell_check.vvp | tee $(NETLIST_DIR)/cell_check.log \
	  && grep -q "^cell-check PASS" $(NETLIST_DIR)/cell_check.log)
	@if [ -f $(NETLIST_SIM) ] && [ -n "$$(find $(NETLIST_DIR) -maxdepth 1 -newer $(NETLIST_SIM) -name '*.*v' -o -newer $(NETLIST_SIM) -name '*.f')" ]; then \
	  rm $(NETLIST_SIM); fi
	ulimit -v $(NETLIST_VMEM_KB) && /usr/bin/time -f "netlist simulator build %e s, largest process %M KB" \
	  timeout $(NETLIST_BUILD_LIMIT) $(NETLIST_MAKE) \
	  VERILATOR="/usr/bin/time -f 'verilator %e s, %U s user, %M KB' -o $(CURDIR)/$(NETLIST_DIR)/verilator.time verilator" \
	  $(NETLIST_SIM) || { echo "netlist simulator build failed or passed $(NETLIST_BUILD_LIMIT) s or $(NETLIST_VMEM_KB) KB"; exit 1; }
	@cat $(NETLIST_DIR)/verilator.time
	rm -f $(NETLIST_TESTS:%=$(NETLIST_DIR)/tb/runs/%.result)
	/usr/bin/time -f "netlist tests %e s, %M KB" $(NETLIST_MAKE) $(NETLIST_TESTS:%=$(NETLIST_DIR)/tb/runs/%.result)
	@failed=0; for t in $(NETLIST_TESTS); do \
	  cat $(NETLIST_DIR)/tb/runs/$$t.result; grep -q '^PASS' $(NETLIST_DIR)/tb/runs/$$t.result || failed=1; \
	done; exit $$failed

# Layout of one block of the layout build (PNR_BLOCK, a module name without
# its tmx_ prefix, such as csr, lane or post_elem) through the stock flow,
# from syn/config.mk and its SDC, followed by the worst slack of each corner
# (syn/pnr_corners.tcl) and its row of the README table (syn/pnr_report.py).
# The flow takes about 18 GB per 60,000 cells, so a block is laid out whole
# only where its synthesized size is at most PNR_MAX_CELLS, and is refused
# after synthesis otherwise. Larger units are laid out at the reduced size
# of their PNR_PARAMS_<block>, and PNR_COMMIT names the RTL in the row.
PNR_BLOCK ?= csr
PNR_MAX_CELLS ?= 40000
PNR_PARAMS_lane := MULTS 8
PNR_PARAMS_array := LANES 1 MULTS 8
PNR_PARAMS_spm := SPM_KB 8
# DMA submodules take the widths of their instances in the layout build
PNR_PARAMS_dma_rd_tr := ENT_W 287
PNR_PARAMS_dma_rd_spw := ENT_W 287
PNR_PARAMS_dma_rd_prm := ENT_W 287
PNR_PARAMS_dma_rd_pc := ENT_W 287
PNR_PARAMS_dma_rd_scl := ENT_W 287
PNR_NICK = tmx_$(PNR_BLOCK)_layout
# tmx_unpack (5,595 ports) and tmx_array (3,045 ports at its reduced size)
# have more ports than pin slots around their floorplans at the default pitch
# of two tracks, so their pins go one track apart. tmx_array's clock pin is
# placed by syn/pins_array.tcl, clear of the others.
PNR_PINS_ONE_TRACK := -min_distance 1 -min_distance_in_tracks
PNR_FLOW_unpack := PLACE_PINS_ARGS="$(PNR_PINS_ONE_TRACK)"
PNR_FLOW_array := PLACE_PINS_ARGS="$(PNR_PINS_ONE_TRACK) -exclude left:37.5-39.7" \
	IO_CONSTRAINTS=$(CURDIR)/syn/pins_array.tcl
PNR_ARGS = $(FLOW_ARGS) DESIGN_NAME=tmx_$(PNR_BLOCK) DESIGN_NICKNAME=$(PNR_NICK) \
	VERILOG_TOP_PARAMS="LANES 2 SPM_KB 16 $(PNR_PARAMS_$(PNR_BLOCK))" $(PNR_FLOW_$(PNR_BLOCK))
PNR_STAT = $(BUILD)/flow/reports/asap7/$(PNR_NICK)/base/synth_stat.txt
PNR_COMMIT ?= $(shell git describe --always --dirty --abbrev=7 2>/dev/null)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(PNR_ARGS) synth
	@cells=$$(awk '/=== design hierarchy ===/ { whole = 1 } $$3 == "cells" { count++; last = $$1; if (whole) { print; exit } } \
	  END { if (!whole && count == 1) print last }' $(PNR_STAT) | awk '{ print $$1 }'); \
	test -n "$$cells" || { echo "no cell count in $(PNR_STAT)"; exit 1; }; \
	test $$cells -le $(PNR_MAX_CELLS) || { echo "tmx_$(PNR_BLOCK) has $$cells cells, above PNR_MAX_CELLS=$(PNR_MAX_CELLS)"; exit 1; }
	$(MAKE) $(PNR_ARGS)
	$(MAKE) $(PNR_ARGS) run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl
	$(PYTHON) syn/pnr_report.py --work $(BUILD)/flow --nickname $(PNR_NICK) --block $(PNR_BLOCK) \
	  --params "$(PNR_PARAMS_$(PNR_BLOCK))" --commit "$(PNR_COMMIT)"

clean:
	rm -rf $(BUILD)
