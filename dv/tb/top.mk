# Top-level testbench: build both sizes, run the test list, summarize
BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)
VJOBS ?= 0
TIMEOUT ?= 900
# A shipped toggle simulator counts about two million toggle bits and writes
# window files of about 650 MB, so its tests get a longer limit. It holds
# about 2.4 GB, so only TOGGLE_SLOTS of them run at once.
TIMEOUT_ship_toggle ?= 1800
TOGGLE_SLOTS ?= 3

TB_DIR := $(BUILD)/tb
# The toggle report runs from the run folder, so a relative interpreter path
# (CI passes the venv as build/venv/bin/python) is made absolute first
PYTHON_RUN := $(if $(findstring /,$(PYTHON)),$(abspath $(PYTHON)),$(PYTHON))
TEST_LIST := dv/tb/tests.txt
KNOWN := dv/tb/known_failures.txt

# DUT_layout / DUT_ship may point at another tmx_top source for bring-up. The
# layout simulator runs the RAM and clock-gate wrappers on the ASAP7 macro
# models, and the other three on their behavioral models.
DUT_layout ?= -DTMX_MACROS -F rtl/tmx_layout.f -F dv/macros/macros.f
DUT_ship ?= -F rtl/tmx_ship.f
PARAMS_layout := -GLANES=2 -GSPM_KB=16
PARAMS_ship := -GLANES=8 -GSPM_KB=128

TB_SOURCES := dv/model/tmx_model_pkg.sv dv/tb/tmx_tb_if.sv dv/tb/tmx_tb_pkg.sv dv/tb/tmx_energy_mon.sv \
              dv/tb/tmx_tb_top.sv \
              dv/tb/tmx_cov_dpi.cpp
TB_HEADERS := $(wildcard dv/tb/*.svh)
SVA_SOURCES := $(wildcard dv/sva/*.sv)
RTL_SOURCES := $(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f' 2>/dev/null)

# Verilator writes the C++ and exits before the compiles start, because it
# holds about 3 GB in the shipped build.
CXX_JOBS := $(if $(filter 0,$(VJOBS)),$(shell nproc),$(VJOBS))
VFLAGS := --cc --exe --main --timing --assert --coverage-user --x-assign unique --x-initial unique \
          --timescale 1ns/1ps --top-module tmx_tb_top -Irtl/include -Idv/tb \
          -Wno-MULTITOP -j $(VJOBS) $(wildcard rtl/lint/waivers.vlt) dv/tb/tb_waivers.vlt

# Code that runs once (constructors, initial values, coverage set-up) is
# compiled at -O0 and the evaluation code at -O1. The test class goes to -O0
# as well, without the precompiled header of the -O1 files, because Verilator
# inlines the model's self-check into it as one function of about 500,000
# lines, which takes gcc minutes to optimize for no gain in run time. The
# build stops if Verilator no longer writes the class under this name (a
# renamed class or package), because the rule would then silently not apply.
TEST_CLASS := Vtmx_tb_top_tmx_tb_pkg__03a__03atmx_tests__Vclpkg
TEST_CLASS_OBJ := $(TEST_CLASS)__%.o
CXX_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
           --eval='$(TEST_CLASS_OBJ): override OPT_FAST = -O0' \
           --eval='$(TEST_CLASS_OBJ): override VK_PCH_I_FAST ='

# Energy tests run on separate toggle-coverage builds of the same sources
DUT_ship_toggle = $(DUT_ship)
DUT_layout_toggle = -F rtl/tmx_layout.f
PARAMS_ship_toggle := $(PARAMS_ship)
PARAMS_layout_toggle := $(PARAMS_layout)
# The toggle builds count toggles in the array, the accumulator, clock gates
# and RAM wrappers only (dv/tb/toggle.vlt). The shipped one splits its
# functions as the line-coverage build does, which about halves its compile
# time.
EXTRA_ship_toggle := --coverage-toggle --output-split-cfuncs 1000 dv/tb/toggle.vlt
EXTRA_layout_toggle := --coverage-toggle dv/tb/toggle.vlt

# The layout simulator carries line and branch coverage of the RTL, which the
# summary checks. The function split is needed because gcc otherwise spends
# about 40 minutes on the single coverage set-up function.
COVERAGE ?= line
COVERAGE_LINE := --coverage-line --output-split-cfuncs 1000 dv/cov/line.vlt
EXTRA_layout := $(if $(filter line,$(COVERAGE)),$(COVERAGE_LINE))

# The other simulators group their C++ into 16 files whatever the core count.
# Verilator keeps a file out of the groups only when it is larger than one
# group's share, and with the two groups that VJOBS=2 gives, the shipped
# build put the test class into a group, out of reach of its -O0 rule. The
# layout simulator is also the unmutated build of the mutant runner, whose
# copies compile with the same flags, so it is not grouped at all, and ccache
# recompiles only the few files that a fault changes.
GROUPS_layout := 0
GROUPS = $(or $(GROUPS_$*),16)

# The builds whose tests run (SKIP_BUILDS leaves some out). The summary and
# the coverage check read the list of the selected tests only.
SKIP_BUILDS ?=
TEST_BUILDS ?= $(filter-out $(SKIP_BUILDS),$(sort $(shell awk '!/^\#/ && NF >= 4 {print $$2}' $(TEST_LIST))))
SELECTED := awk -v builds=" $(TEST_BUILDS) " '/^\#/ || NF < 4 || index(builds, " " $$2 " ")' $(TEST_LIST)
SELECTED_LIST := $(TB_DIR)/tests_selected.txt
TESTS := $(shell $(SELECTED) | awk '!/^\#/ && NF >= 4 {print $$1}')
BUILDS := $(TEST_BUILDS)
LAYOUT_TESTS := $(shell $(SELECTED) | awk '!/^\#/ && NF >= 4 && $$2 == "layout" {print $$1}')

.PHONY: all build run summary coverage $(BUILDS)

# Builds and runs share one make, so the layout tests start while the shipped
# simulator still compiles
all:
	@$(MAKE) --no-print-directory -f dv/tb/top.mk BUILD=$(BUILD) -j$(JOBS) -k run || true
	@$(MAKE) --no-print-directory -f dv/tb/top.mk BUILD=$(BUILD) summary

build: $(foreach b,$(BUILDS),$(TB_DIR)/$(b)/obj/Vtmx_tb_top)

# One simulator per build. The mutant runner builds the layout simulator in
# the same folder, so the build runs under a lock, and the make inside it
# looks at the time stamps again once it holds the lock.
SIM_DEPS := $(TB_SOURCES) $(TB_HEADERS) $(SVA_SOURCES) $(RTL_SOURCES) $(wildcard dv/macros/*) dv/tb/top.mk \
            dv/tb/toggle.vlt dv/cov/line.vlt

ifeq ($(SIM_LOCKED),)
$(TB_DIR)/%/obj/Vtmx_tb_top: $(SIM_DEPS)
	@mkdir -p $(TB_DIR)/$*
	@flock $(TB_DIR)/$*.lock $(MAKE) --no-print-directory -f dv/tb/top.mk BUILD=$(BUILD) SIM_LOCKED=1 $@
else
$(TB_DIR)/%/obj/Vtmx_tb_top: $(SIM_DEPS)
	$(VERILATOR) $(VFLAGS) --output-groups $(GROUPS) $(EXTRA_$*) $(PARAMS_$*) --Mdir $(TB_DIR)/$*/obj $(DUT_$*) $(SVA_SOURCES) \
	  $(TB_SOURCES) > $(TB_DIR)/$*/build.log 2>&1 || { tail -40 $(TB_DIR)/$*/build.log; exit 1; }
	@grep -Eq '^ +$(TEST_CLASS)__[0-9]+ ' $(TB_DIR)/$*/obj/Vtmx_tb_top_classes.mk || { \
	  echo "$(TB_DIR)/$*: Verilator wrote no $(TEST_CLASS)__<n>.cpp of its own, so the -O0 rule"; \
	  echo "of TEST_CLASS_OBJ would not apply. Set TEST_CLASS in dv/tb/top.mk to the test class's file name."; \
	  exit 1; }
	$(MAKE) -C $(TB_DIR)/$*/obj -f Vtmx_tb_top.mk -j $(CXX_JOBS) $(CXX_OPT) Vtmx_tb_top \
	  >> $(TB_DIR)/$*/build.log 2>&1 || { tail -40 $(TB_DIR)/$*/build.log; exit 1; }
endif

# make starts the earliest ready prerequisite first, so the shipped tests,
# which are the longest, come first
SHIP_TESTS := $(shell $(SELECTED) | awk '!/^\#/ && NF >= 4 && $$2 ~ /^ship/ {print $$1}')

run: $(foreach t,$(SHIP_TESTS) $(filter-out $(SHIP_TESTS),$(TESTS)),$(TB_DIR)/runs/$(t).result)

# A test passes when the simulator exits cleanly and prints TEST PASSED.
# With +VECTORS the model's INT8 vectors also go through the onnxruntime check.
# +FPVECTORS runs the model's floating-point vectors through dv/py/xcheck_fp.py,
# and +TOGGLE hands the toggle windows that the test wrote to the toggle report.
# The toggle reports of one build run one at a time, because a shipped one
# can hold about 800 MB. A toggle build's own coverage file keeps only its
# covergroup bins, which the summary merges, because its toggle points make
# it as large as a window file.
.SECONDEXPANSION:
$(TB_DIR)/runs/%.result: $(TEST_LIST) \
    $$(TB_DIR)/$$(shell awk -v n=$$* '$$$$1 == n {print $$$$2}' $$(TEST_LIST))/obj/Vtmx_tb_top
	@mkdir -p $(TB_DIR)/runs
	@line=$$(awk -v n=$* '$$1 == n' $(TEST_LIST)); \
	set -- $$line; name=$$1; build=$$2; test=$$3; seed=$$4; shift 4; \
	args=""; vectors=""; fpvectors=""; toggle=""; \
	for a in "$$@"; do \
	  if [ "$$a" = "+VECTORS" ]; then vectors=$(TB_DIR)/runs/$$name.vectors; args="$$args +VECTORS=$$name.vectors"; \
	  elif [ "$$a" = "+FPVECTORS" ]; then fpvectors=$(TB_DIR)/runs/$$name.fpvec; args="$$args +FPVECTORS=$$name.fpvec"; \
	  elif [ "$$a" = "+TOGGLE" ]; then toggle=$(TB_DIR)/runs/$$name.toggle; rm -f $$toggle; args="$$args +TOGGLE=$$name"; \
	  else args="$$args $$a"; fi; \
	done; \
	log=$(TB_DIR)/runs/$$name.log; \
	limit=$(TIMEOUT); slot=""; \
	if [ $$build = ship_toggle ]; then \
	  limit=$(TIMEOUT_ship_toggle); \
	  slot="flock ../ship_toggle.$$(awk -v n=$$name '$$2 == "ship_toggle" {i++} $$1 == n {print i % $(TOGGLE_SLOTS)}' \
	    $(TEST_LIST)).lock"; \
	fi; \
	start=$$(date +%s); \
	( cd $(TB_DIR)/runs && $$slot timeout $$limit ../$$build/obj/Vtmx_tb_top +TEST=$$test \
	    +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+coverage+file+$$name.cov $$args ) > $$log 2>&1; \
	rc=$$?; \
	case $$build in *_toggle) \
	  if [ -f $(TB_DIR)/runs/$$name.cov ]; then \
	    covergroup=$$(printf '\001t\002covergroup'); \
	    LC_ALL=C grep -a -e '^[#]' -e "$$covergroup" $(TB_DIR)/runs/$$name.cov > $(TB_DIR)/runs/$$name.cov.bins; \
	    mv $(TB_DIR)/runs/$$name.cov.bins $(TB_DIR)/runs/$$name.cov; \
	  fi;; \
	esac; \
	status=FAIL; \
	if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log; then status=PASS; fi; \
	if [ $$rc -eq 124 ]; then echo "wall-clock timeout after $$limit s" >> $$log; fi; \
	if [ $$status = PASS ] && [ -n "$$vectors" ]; then \
	  if $(PYTHON) dv/py/xcheck_int8.py $$vectors >> $$log 2>&1; then :; else status=FAIL; fi; \
	fi; \
	if [ $$status = PASS ] && [ -n "$$fpvectors" ]; then \
	  if $(PYTHON) dv/py/xcheck_fp.py $$fpvectors >> $$log 2>&1; then :; else status=FAIL; fi; \
	fi; \
	if [ -n "$$toggle" ]; then \
	  if ( cd $(TB_DIR)/runs && flock ../$$build.toggle.lock \
	      $(PYTHON_RUN) $(CURDIR)/dv/tb/toggle_report.py $$name.toggle ) >> $$log 2>&1; then :; \
	  else status=FAIL; fi; \
	fi; \
	echo "$$status $$name $$(( $$(date +%s) - start ))s" > $@; \
	echo "$$status $$name ($$build, seed $$seed)"

summary:
	@passed=0; failed=0; unexpected=0; \
	rm -f $(TB_DIR)/results.txt; \
	for t in $(TESTS); do \
	  r=$(TB_DIR)/runs/$$t.result; \
	  if [ -f $$r ] && grep -q '^PASS' $$r; then passed=$$((passed+1)); \
	  else \
	    failed=$$((failed+1)); \
	    reason=$$(awk -v n=$$t '$$1 == n {$$1=""; sub(/^ /, ""); print}' $(KNOWN)); \
	    if [ -n "$$reason" ]; then echo "known failure: $$t ($$reason)"; \
	    else echo "FAILED: $$t (log $(TB_DIR)/runs/$$t.log)"; unexpected=$$((unexpected+1)); fi; \
	  fi; \
	  if [ -f $(TB_DIR)/runs/$$t.log ]; then \
	    grep '^RESULT' $(TB_DIR)/runs/$$t.log | sed "s|^RESULT |$$t: |; s|$$| [make test-top]|" >> $(TB_DIR)/results.txt; \
	  fi; \
	done; \
	touch $(TB_DIR)/results.txt; \
	cat $(TB_DIR)/results.txt; \
	if [ -n "$(LAYOUT_TESTS)" ]; then \
	  $(SELECTED) > $(SELECTED_LIST); \
	  if $(PYTHON) dv/cov/cov_report.py --tests $(SELECTED_LIST) --runs $(TB_DIR)/runs --out $(TB_DIR)/cov \
	      > $(TB_DIR)/coverage.txt 2>&1; then \
	    grep -E '^(line coverage|covergroup bins|known hole|listed as)' $(TB_DIR)/coverage.txt; \
	  else \
	    echo "FAILED: coverage (report $(TB_DIR)/cov/report.txt)"; \
	    awk '/^largest holes/ {skip = 1} /^$$/ {skip = 0} !skip' $(TB_DIR)/coverage.txt; \
	    unexpected=$$((unexpected+1)); \
	  fi; \
	elif $(PYTHON) dv/py/cover_report.py $(TB_DIR)/runs/*.cov > $(TB_DIR)/coverage.txt 2>&1; then \
	  grep ' of .* bins hit' $(TB_DIR)/coverage.txt; \
	else \
	  echo "FAILED: covergroup report"; cat $(TB_DIR)/coverage.txt; unexpected=$$((unexpected+1)); \
	fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$unexpected -eq 0 ]

# The coverage check of the summary alone, on the runs of the test list,
# running those that are missing
coverage: $(foreach t,$(TESTS),$(TB_DIR)/runs/$(t).result)
	$(SELECTED) > $(SELECTED_LIST)
	$(PYTHON) dv/cov/cov_report.py --tests $(SELECTED_LIST) --runs $(TB_DIR)/runs --out $(TB_DIR)/cov
