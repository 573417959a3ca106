# Unit testbenches: lane, accumulator, DMA, post-processor, load transposer
# and RAM-backed FIFO, and the accumulator bench at one lane
BUILD ?= build
UNITS := lane acc dma post xpose fifo

.PHONY: all $(UNITS) acc_one

all: $(UNITS) acc_one

# The mutant runner builds the same benches in the same folder, so each
# bench's build holds a lock. Whichever comes second finds it up to date.
$(UNITS):
	@mkdir -p $(BUILD)/unit
	flock $(BUILD)/unit/$@.lock $(MAKE) -f dv/unit/$@/run.mk BUILD=$(BUILD) build
	$(MAKE) -f dv/unit/$@/run.mk BUILD=$(BUILD) run

acc_one:
	@mkdir -p $(BUILD)/unit
	flock $(BUILD)/unit/$@.lock $(MAKE) -f dv/unit/acc/run.mk BUILD=$(BUILD) CONFIGS=one build
	$(MAKE) -f dv/unit/acc/run.mk BUILD=$(BUILD) CONFIGS=one run
