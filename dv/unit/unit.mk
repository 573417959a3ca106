# Unit testbenches: lane, accumulator, DMA and post-processor
BUILD ?= build
UNITS := lane acc dma post

.PHONY: all $(UNITS)

all: $(UNITS)

$(UNITS):
	$(MAKE) -f dv/unit/$@/run.mk BUILD=$(BUILD) run
