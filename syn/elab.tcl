# Elaboration checks with Yosys: no unintended latch, combinational loop,
# undriven or multiply driven net. The clock-gate wrapper holds the only
# intended latch. With MACROS=1 the RAM and clock-gate wrappers are read in
# their macro variant (TMX_MACROS) against the port views of the ASAP7
# macros, so that the glue around the macros gets the same checks.
set build $::env(B)
set macros [expr {[info exists ::env(MACROS)] && $::env(MACROS) eq "1"}]

if {$macros} {
  yosys read_slang -D TMX_MACROS --keep-hierarchy --top tmx_top -F rtl/tmx_${build}.f syn/asap7_macros.v
} else {
  yosys read_slang --keep-hierarchy --top tmx_top -F rtl/tmx_${build}.f
}
yosys hierarchy -check -top tmx_top

# Only the RAM and clock-gate wrappers differ between the two variants, so
# the macro variant checks them and the modules they instantiate, and leaves
# the rest of the design to the behavioral run. The ports of the wrappers are
# the same in both variants.
if {$macros} {
  yosys select -set checked {tmx_ram_1rw$*} {tmx_ram_1r1w$*} {tmx_cg$*}
  yosys select -set checked @checked @checked %M
  yosys select -set checked @checked @checked %M
  set scope @checked
} else {
  set scope *
}
yosys proc $scope
yosys opt_clean $scope

yosys select -assert-none {t:$*latch*} $scope %i tmx_cg*/* %d
yosys check -assert $scope

# The macro variant must instantiate macros at all, or it checked the
# behavioral models again. No array left in flops may hold more than the
# 4,096 bits that the flow's memory limit allows.
if {$macros} {
  yosys select -assert-min 1 t:fakeram7_* t:fakeregfile_* %u
  yosys memory_collect
  set too_large 0
  foreach path [split [string trim [yosys tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
    if {$path eq ""} continue
    set index [string first "/" $path]
    set module [string range $path 0 [expr {$index - 1}]]
    set instance [string range $path [expr {$index + 1}] end]
    set bits [expr {[rtlil::get_param -uint $module $instance WIDTH] * \
                    [rtlil::get_param -uint $module $instance SIZE]}]
    if {$bits > 4096} {
      puts "flop array $path holds $bits bits, above 4,096"
      set too_large 1
    }
  }
  if {$too_large} {
    error "flop arrays above 4,096 bits in the $build build"
  }
}
