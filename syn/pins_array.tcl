# Clock pin of the reduced tmx_array, alone in the middle of the left edge.
# Its data pins sit one track apart, and a data pin one track from the clock
# pin leaves an M5 spacing violation that the router cannot clear, so the
# Makefile keeps the other pins out of 37.5 to 39.7 um on that edge.
place_pin -pin_name clk -layer M4 -location {0 38.6} -pin_size {0.084 0.024} -force_to_die_boundary
