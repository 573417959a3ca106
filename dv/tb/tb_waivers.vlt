`verilator_config
// Testbench classes mix int and bit-vector arithmetic on purpose
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/model/*"
lint_off -rule WIDTHEXPAND -file "*dv/model/*"
// Bound checkers compare narrow fields with integer constants
lint_off -rule WIDTHTRUNC -file "*dv/sva/*"
lint_off -rule WIDTHEXPAND -file "*dv/sva/*"
