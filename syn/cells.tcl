# Leaf cells under each top-level instance, a Liberty model counting as one
proc report_leaf_cells {} {
  set counts [dict create]
  foreach cell [get_cells -hierarchical *] {
    if { [get_property $cell is_hierarchical] } {
      continue
    }
    set name [get_full_name $cell]
    set slash [string first / $name]
    if { $slash < 0 } {
      dict incr counts (top)
    } else {
      dict incr counts [string range $name 0 [expr {$slash - 1}]]
    }
  }
  dict for {instance count} $counts {
    puts "leaf cells $instance $count"
  }
}
