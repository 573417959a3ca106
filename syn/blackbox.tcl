# Blocks synthesized on their own are blackboxes here. OpenSTA reads no
# parameters on cell instances, so their cells lose them (each block is
# synthesized alone with the same values), and keep_hierarchy needs a cost
# for every blackbox.
if { [env_var_exists_and_non_empty SYNTH_BLACKBOXES] } {
  foreach module $::env(SYNTH_BLACKBOXES) {
    set names {}
    foreach line [split [tee -q -s result.string dump t:$module] "\n"] {
      if { [regexp {^\s*parameter \\(\S+)} $line -> name] } {
        lappend names $name
      }
    }
    foreach name [lsort -unique $names] {
      setparam -unset $name t:$module
    }
    rtlil::set_attr -mod -uint $module gate_cost_equivalent 1
  }
}
