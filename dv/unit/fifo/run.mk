# tmx_fifo_ram bench, once on the behavioral RAM model and once on the
# ASAP7 macro models
BUILD ?= build
VERILATOR ?= verilator
OUT := $(BUILD)/unit/fifo
SOURCES := dv/unit/fifo/tmx_fifo_ram_tb.sv rtl/lib/tmx_fifo_ram.v rtl/lib/tmx_ram_1r1w.v \
           rtl/lib/tmx_ram_model_1r1w.v dv/sva/tmx_lib_sva.sv
VFLAGS := --binary --assert --timing -Wno-fatal -Wno-MULTITOP --x-assign unique --x-initial unique \
          --top-module tmx_fifo_ram_tb -CFLAGS -O0

.PHONY: run build
run: $(OUT)/model.result $(OUT)/macros.result

build: $(OUT)/model/Vtmx_fifo_ram_tb $(OUT)/macros/Vtmx_fifo_ram_tb

$(OUT)/model/Vtmx_fifo_ram_tb: $(SOURCES) dv/unit/fifo/run.mk
	@mkdir -p $(OUT)
	$(VERILATOR) $(VFLAGS) --Mdir $(OUT)/model $(SOURCES) > $(OUT).model.log 2>&1 || { tail -20 $(OUT).model.log; exit 1; }

$(OUT)/macros/Vtmx_fifo_ram_tb: $(SOURCES) dv/unit/fifo/run.mk
	@mkdir -p $(OUT)
	$(VERILATOR) $(VFLAGS) -DTMX_MACROS --Mdir $(OUT)/macros $(SOURCES) -F dv/macros/macros.f \
	  > $(OUT).macros.log 2>&1 || { tail -20 $(OUT).macros.log; exit 1; }

$(OUT)/%.result: $(OUT)/%/Vtmx_fifo_ram_tb
	$< +verilator+rand+reset+2 +verilator+seed+7 > $(OUT)/$*.log 2>&1; \
	if grep -q '^TEST PASSED' $(OUT)/$*.log; then echo "PASS fifo_$*" | tee $@; \
	else echo "FAIL fifo_$*"; tail -5 $(OUT)/$*.log; rm -f $@; exit 1; fi
