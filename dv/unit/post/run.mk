# Post-processor unit tests, both builds
BUILD ?= build
VERILATOR ?= verilator
HERE := $(dir $(lastword $(MAKEFILE_LIST)))
# Sources are named from the repository root as make runs there, because
# Verilator writes their paths into the C++ and the mutant copies must
# compile to the same objects for ccache
ROOT ?= .
OUT := $(abspath $(BUILD))/unit/post
MODEL ?= $(ROOT)/dv/model/tmx_model_pkg.sv

SOURCES := \
	$(ROOT)/rtl/lib/tmx_ram_1r1w.v \
	$(ROOT)/rtl/lib/tmx_ram_model_1r1w.v \
	$(addprefix $(ROOT)/rtl/post/,$(shell cat $(ROOT)/rtl/post/tmx_post.f)) \
	$(ROOT)/dv/sva/tmx_post_sva.sv \
	$(MODEL) \
	$(ROOT)/dv/unit/post/tb_post.sv

VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-I$(ROOT)/rtl/include --top-module tb_post -Wno-MULTITOP -j 2 --output-groups 0 \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

ship_PARAMS := -GLANES=8 -GSPM_KB=128
# The layout build runs the RAM wrappers on the ASAP7 macro models
layout_PARAMS := -GLANES=2 -GSPM_KB=16 -DTMX_MACROS -F $(ROOT)/dv/macros/macros.f

# build:test:seed:blocks:ready:sout:drive
TESTS := \
	ship:readme:1:0:100:100:100 \
	ship:rate:2:0:100:100:100 \
	ship:int:3:8:70:100:80 \
	ship:ties:4:8:100:100:100 \
	ship:ties:21:16:100:100:100 \
	ship:requantize_ties:22:8:80:100:90 \
	ship:scale:5:8:80:100:90 \
	ship:special:6:8:60:100:70 \
	ship:leaky:7:8:90:100:100 \
	ship:clamp:8:8:90:100:90 \
	ship:mx:9:8:80:30:90 \
	ship:mx:10:8:100:10:100 \
	ship:random:11:12:50:50:60 \
	ship:random:12:12:90:70:100 \
	ship:flush:13:0:70:60:80 \
	ship:reset:14:0:70:60:80 \
	layout:readme:1:0:100:100:100 \
	layout:rate:2:0:100:100:100 \
	layout:int:3:16:70:100:80 \
	layout:ties:4:16:100:100:100 \
	layout:ties:21:32:100:100:100 \
	layout:requantize_ties:22:16:80:100:90 \
	layout:scale:5:16:80:100:90 \
	layout:special:6:16:60:100:70 \
	layout:leaky:7:16:90:100:100 \
	layout:clamp:8:16:90:100:90 \
	layout:mx:9:16:80:30:90 \
	layout:mx:10:16:100:10:100 \
	layout:random:11:24:50:50:60 \
	layout:random:12:24:90:70:100 \
	layout:random:15:40:30:20:50 \
	layout:mx:16:24:60:50:70 \
	layout:flush:13:0:70:60:80 \
	layout:reset:14:0:70:60:80

.PHONY: run build
.NOTPARALLEL:

run: build
	@pass=0; fail=0; \
	for t in $(TESTS); do \
	  set -- $$(echo $$t | tr ':' ' '); \
	  log=$(OUT)/$$1-$$2-$$3.log; \
	  if $(OUT)/$$1/Vtb_post +verilator+rand+reset+2 +verilator+seed+$$3 \
	       +test=$$2 +blocks=$$4 +ready=$$5 +sout=$$6 +drive=$$7 > $$log 2>&1 && \
	     grep -q "^TEST $$2 PASS" $$log; then \
	    pass=$$((pass + 1)); echo "PASS $$t"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $$t (see $$log)"; grep -v "^- " $$log | tail -5; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

build: $(OUT)/ship/Vtb_post $(OUT)/layout/Vtb_post

$(OUT)/%/Vtb_post: $(SOURCES) $(wildcard $(ROOT)/rtl/include/*.vh $(ROOT)/dv/macros/*) $(HERE)run.mk
	@mkdir -p $(OUT)/$*
	$(VERILATOR) $(VFLAGS) $($*_PARAMS) -Mdir $(OUT)/$* -o Vtb_post $(SOURCES) > $(OUT)/$*/build.log 2>&1 || \
	  { tail -30 $(OUT)/$*/build.log; exit 1; }
