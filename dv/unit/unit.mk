# Unit testbenches: lane, accumulator and DMA
BUILD ?= build
UNITS := lane acc dma

.PHONY: all $(UNITS)

all: $(UNITS)

$(UNITS):
	$(MAKE) -f dv/unit/$@/run.mk BUILD=$(BUILD) run
