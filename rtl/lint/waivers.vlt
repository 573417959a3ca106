`verilator_config
// Waivers, each with its reason
// The clock-gate wrapper latch is the integrated clock gate itself
lint_off -rule LATCH -file "*tmx_cg.v"
