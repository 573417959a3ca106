# Accumulator and post-processor unit tests, both builds and the one-lane size
BUILD ?= build
JOBS ?= 2
VERILATOR ?= verilator
HERE := $(dir $(lastword $(MAKEFILE_LIST)))
# Sources are named from the repository root as make runs there, because
# Verilator writes their paths into the C++ and the mutant copies must
# compile to the same objects for ccache
ROOT ?= .
OUT := $(abspath $(BUILD))/unit/acc

MODEL_PKG ?= $(ROOT)/dv/model/tmx_model_pkg.sv

SOURCES := \
	$(MODEL_PKG) \
	$(ROOT)/rtl/lib/tmx_ram_model_1r1w.v \
	$(ROOT)/rtl/lib/tmx_ram_1r1w.v \
	$(addprefix $(ROOT)/rtl/acc/,$(shell cat $(ROOT)/rtl/acc/tmx_acc.f)) \
	$(addprefix $(ROOT)/rtl/post/,$(shell cat $(ROOT)/rtl/post/tmx_post.f)) \
	$(ROOT)/dv/sva/tmx_acc_sva.sv \
	$(ROOT)/dv/sva/tmx_acc_prior_sva.sv \
	$(ROOT)/dv/sva/tmx_post_sva.sv \
	$(ROOT)/dv/unit/acc/tb_acc_pkg.sv \
	$(ROOT)/dv/unit/acc/tb_acc.sv

# The bench is small at run time, so the C++ is built without optimization
VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-I$(ROOT)/rtl/include --top-module tb_acc -Wno-MULTITOP -j $(JOBS) --output-groups 0 \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

# Sizes to build and run; mutant runs can take the layout build alone, and
# the one-lane size of the reduced layout runs as a unit of its own
CONFIGS ?= ship layout

ship_PARAMS := -GLANES=8 -GSPM_KB=128
# The layout build runs the RAM wrappers on the ASAP7 macro models
layout_PARAMS := -GLANES=2 -GSPM_KB=16 -DTMX_MACROS -F $(ROOT)/dv/macros/macros.f
one_PARAMS := -GLANES=1 -GSPM_KB=16 -DTMX_MACROS -F $(ROOT)/dv/macros/macros.f

# build:test:seed:blocks:ready
TESTS := \
	ship:full:1:4:100 \
	ship:narrow:2:12:100 \
	ship:random:3:24:60 \
	ship:random:13:24:30 \
	ship:reset:8:18:80 \
	ship:queue:9:60:70 \
	layout:narrow:4:24:100 \
	layout:random:5:60:50 \
	layout:random:6:60:20 \
	layout:random:14:60:90 \
	layout:reset:7:18:60 \
	layout:reset:15:30:40 \
	layout:queue:9:60:60 \
	ship:mixed:21:12:80 \
	ship:mixed_narrow:24:12:100 \
	ship:edges:26:4:100 \
	ship:modes:28:18:90 \
	ship:mixed_reset:30:18:70 \
	layout:mixed:22:60:60 \
	layout:mixed:32:60:30 \
	layout:mixed_narrow:23:36:100 \
	layout:edges:25:16:100 \
	layout:modes:27:27:80 \
	layout:mixed_reset:29:30:50 \
	one:narrow:4:24:100 \
	one:random:5:60:50 \
	one:random:6:60:20 \
	one:random:14:60:90 \
	one:reset:7:18:60 \
	one:reset:15:30:40 \
	one:queue:9:60:60 \
	one:mixed:22:60:60 \
	one:mixed:32:60:30 \
	one:mixed_narrow:23:36:100 \
	one:edges:25:16:100 \
	one:modes:27:27:80 \
	one:mixed_reset:29:30:50 \
	ship:sparse:41:12:80 \
	ship:sparse_narrow:42:12:100 \
	layout:sparse:43:60:60 \
	layout:sparse_narrow:44:36:100 \
	one:sparse:43:60:60 \
	one:sparse_narrow:44:36:100

.PHONY: run build
.NOTPARALLEL:

# Known issues: run and reported, but they do not fail the target
KNOWN :=

run: build
	@pass=0; fail=0; known=0; \
	for t in $(filter $(addsuffix :%,$(CONFIGS)),$(TESTS)); do \
	  set -- $$(echo $$t | tr ':' ' '); \
	  log=$(OUT)/$$1-$$2-$$3.log; \
	  if $(OUT)/$$1/Vtb_acc +verilator+rand+reset+2 +verilator+seed+$$3 \
	       +test=$$2 +blocks=$$4 +ready=$$5 > $$log 2>&1 && grep -q "^TEST $$2 PASS" $$log; then \
	    pass=$$((pass + 1)); echo "PASS $$t"; \
	  elif echo " $(KNOWN) " | grep -q " $$t "; then \
	    known=$$((known + 1)); echo "KNOWN FAIL $$t (see $$log)"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$t (see $$log)"; tail -5 $$log; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed, $$known known failures"; \
	test $$fail -eq 0

build: $(foreach c,$(CONFIGS),$(OUT)/$(c)/Vtb_acc)

$(OUT)/%/Vtb_acc: $(SOURCES) $(wildcard $(ROOT)/rtl/include/*.vh $(ROOT)/dv/macros/*) $(HERE)run.mk
	@mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) $($*_PARAMS) -Mdir $(OUT)/$* -o Vtb_acc $(SOURCES) > $(OUT)/$*/build.log 2>&1 || \
	  { tail -30 $(OUT)/$*/build.log; exit 1; }
