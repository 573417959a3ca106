# Reference model alone: the README's worked examples, random floating-point
# and MX jobs cross-checked by dv/py/xcheck_fp.py, INT8 convolutions,
# transposed-B GEMMs and attention batches cross-checked by dv/py/xcheck_int8.py,
# and 2:4 sparse INT8 GEMMs and convolutions by dv/py/xcheck_sparse.py
BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3
SEEDS ?= 1 2 3
# Seeds that run the model at the shipped build's block and chunk sizes
SHIP_SEEDS ?= 3

MODEL_DIR := $(BUILD)/model
MODEL_SOURCES := dv/model/tmx_model_pkg.sv dv/model/tmx_load_model_pkg.sv \
	dv/model/tmx_load_check_pkg.sv dv/model/tmx_model_vectors.sv

.PHONY: run

run: $(MODEL_DIR)/obj/Vtmx_model_vectors
	@for seed in $(SEEDS); do \
	  size="+LANES=2 +SPM_KB=16"; \
	  case " $(SHIP_SEEDS) " in *" $$seed "*) size="+LANES=8 +SPM_KB=128";; esac; \
	  ( cd $(MODEL_DIR) && ./obj/Vtmx_model_vectors +SEED=$$seed +JOBS=40 $$size \
	      +FPVECTORS=model_$$seed.fpvec +VECTORS=model_$$seed.vectors \
	      +SPVECTORS=model_$$seed.spvec ) \
	    > $(MODEL_DIR)/model_$$seed.log 2>&1 || { cat $(MODEL_DIR)/model_$$seed.log; exit 1; }; \
	  $(PYTHON) dv/py/xcheck_fp.py $(MODEL_DIR)/model_$$seed.fpvec || exit 1; \
	  $(PYTHON) dv/py/xcheck_int8.py $(MODEL_DIR)/model_$$seed.vectors || exit 1; \
	  $(PYTHON) dv/py/xcheck_sparse.py $(MODEL_DIR)/model_$$seed.spvec || exit 1; \
	done

$(MODEL_DIR)/obj/Vtmx_model_vectors: $(MODEL_SOURCES) dv/model/model.mk
	@mkdir -p $(MODEL_DIR)
	$(VERILATOR) --binary -j 2 -Wno-fatal -Irtl/include --top-module tmx_model_vectors \
	  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
	  --Mdir $(MODEL_DIR)/obj \
	  $(MODEL_SOURCES) > $(MODEL_DIR)/build.log 2>&1 || { tail -40 $(MODEL_DIR)/build.log; exit 1; }
