# Unit testbenches: lane, accumulator, DMA, post-processor and load transposer
BUILD ?= build
UNITS := lane acc dma post xpose

.PHONY: all $(UNITS)

all: $(UNITS)

# The mutant runner builds the same benches in the same folder, so each
# bench's build holds a lock. Whichever comes second finds it up to date.
$(UNITS):
	@mkdir -p $(BUILD)/unit
	flock $(BUILD)/unit/$@.lock $(MAKE) -f dv/unit/$@/run.mk BUILD=$(BUILD) build
	$(MAKE) -f dv/unit/$@/run.mk BUILD=$(BUILD) run
