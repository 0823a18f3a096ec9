# Timing and size of the synthesized netlist, per unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset net has no buffer tree until placement, so only data paths are timed here
set_false_path -from [get_ports rst_ni]

# Buffer nets that break the slew and load limits, as placement will. Without this a RAM address
# bit driving 64 macros shows several nanoseconds of slew.
set raw_slack [sta::worst_slack -corner WC -max]
repair_design

set report [open $::env(REPORTS_DIR)/1_timing.txt w]

proc unit_of {name} {
  set slash [string first / $name]
  if {$slash < 0} {
    return "(top)"
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

# Cells, area and macros
set block [ord::get_db_block]
set micron [expr {double([$block getDbUnitsPerMicron])}]
array set cells {}
array set area {}
array set macros {}
foreach inst [$block getInsts] {
  set unit [unit_of [$inst getName]]
  set master [$inst getMaster]
  if {![info exists cells($unit)]} {
    set cells($unit) 0
    set area($unit) 0.0
    set macros($unit) 0
  }
  incr cells($unit)
  set area($unit) [expr {$area($unit) + [$master getWidth] * [$master getHeight] / $micron / $micron}]
  if {[$master isBlock]} {
    incr macros($unit)
  }
}

puts $report [format "%-16s %8s %12s %7s" unit cells "area um2" macros]
set total_cells 0
set total_area 0.0
set total_macros 0
foreach unit [lsort [array names cells]] {
  puts $report [format "%-16s %8d %12.1f %7d" $unit $cells($unit) $area($unit) $macros($unit)]
  incr total_cells $cells($unit)
  set total_area [expr {$total_area + $area($unit)}]
  incr total_macros $macros($unit)
}
puts $report [format "%-16s %8d %12.1f %7d\n" total $total_cells $total_area $total_macros]

# Blocks of over 5,000 cells one and two levels below a unit, with generate scopes folded into
# the instance that holds them
array set block_cells {}
foreach inst [$block getInsts] {
  set path [lrange [split [$inst getName] /] 0 end-1]
  for {set level 2} {$level <= min(3, [llength $path])} {incr level} {
    set scope {}
    foreach part [lrange $path 0 [expr {$level - 1}]] {
      lappend scope [lindex [split $part .] 0]
    }
    set scope [join $scope /]
    if {![info exists block_cells($scope)]} {
      set block_cells($scope) 0
    }
    incr block_cells($scope)
  }
}

puts $report [format "%-40s %8s" block cells]
foreach scope [lsort [array names block_cells]] {
  if {$block_cells($scope) > 5000} {
    puts $report [format "%-40s %8d" $scope $block_cells($scope)]
  }
}
puts $report ""

# Worst setup path into every unit at the slow corner
proc clock_port {pin} {
  return [expr {[get_property $pin is_port] && [get_full_name $pin] eq "clk_i"}]
}

proc data_pins {path} {
  set pins [lreverse [$path pins]]
  while {[clock_port [lindex $pins 0]]} {
    set pins [lrange $pins 1 end]
  }
  return $pins
}

proc logic_depth {pins} {
  set depth 0
  foreach pin $pins {
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  if {![get_property [lindex $pins 0] is_port]} {
    incr depth -1
  }
  return $depth
}

proc point_name {pin} {
  if {[get_property $pin is_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [get_cells -of_objects $pin]]
}

proc pin_unit {pin} {
  if {[get_property $pin is_port]} {
    return "(ports)"
  }
  return [unit_of [get_full_name [get_cells -of_objects $pin]]]
}

array set worst {}
array set failing {}
foreach path_end [find_timing_paths -path_delay max -corner WC -group_path_count 1000000 \
                    -endpoint_path_count 1 -sort_by_slack] {
  set end_pin [$path_end pin]
  set unit [pin_unit $end_pin]
  set slack [expr {[$path_end slack] * 1e12}]
  if {$slack < 0} {
    incr failing($unit)
  }
  if {![info exists worst($unit)]} {
    set pins [data_pins [$path_end path]]
    set worst($unit) [list $slack [point_name [lindex $pins 0]] [point_name $end_pin] \
                        [logic_depth $pins]]
  }
}

puts $report [format "%-16s %8s %8s %6s  %s" unit "slack ps" failing depth "start -> end"]
foreach unit [lsort [array names worst]] {
  lassign $worst($unit) slack start end depth
  set count 0
  if {[info exists failing($unit)]} {
    set count $failing($unit)
  }
  puts $report [format "%-16s %8.0f %8d %6d  %s -> %s" $unit $slack $count $depth $start $end]
}
puts $report ""

puts $report "setup WNS at WC before buffering [format %.0f $raw_slack] ps"
puts $report "setup WNS at WC [format %.0f [sta::worst_slack -corner WC -max]] ps,\
  TNS [format %.0f [sta::total_negative_slack -corner WC -max]] ps"
puts $report "hold WNS at BC with ideal clocks [format %.0f [sta::worst_slack -corner BC -min]] ps"
close $report
puts [exec cat $::env(REPORTS_DIR)/1_timing.txt]

report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew} -digits 0 > $::env(REPORTS_DIR)/1_timing_paths.txt
