# Unit testbenches: lane, accumulator, DMA, post-processor and load transposer
BUILD ?= build
UNITS := lane acc dma post xpose

.PHONY: all $(UNITS)

all: $(UNITS)

$(UNITS):
	$(MAKE) -f dv/unit/$@/run.mk BUILD=$(BUILD) run
