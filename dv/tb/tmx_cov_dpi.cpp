// Coverage counters under testbench control, for toggle windows
#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void tmx_cov_zero() { Verilated::threadContextp()->coveragep()->zero(); }

// Per-instance points, so every lane keeps its own counts
extern "C" void tmx_cov_write(const char* filename) {
    VerilatedCovContext* coverage = Verilated::threadContextp()->coveragep();
    coverage->forcePerInstance(true);
    coverage->write(filename);
    coverage->forcePerInstance(false);
}
