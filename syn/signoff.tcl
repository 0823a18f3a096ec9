# Layout checks: routed nets, router DRC and slack at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set failures {}

if {![design_is_routed]} {
  lappend failures "unrouted nets"
}

set violations 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set violations [regexp -all -line {^\s*violation type} [exec cat $drc_report]]
}
if {$violations > 0} {
  lappend failures "$violations router DRC violations"
}

set setup [sta::worst_slack -corner WC -max]
set hold [sta::worst_slack -corner BC -min]
puts [format "setup WNS at WC %.0f ps, hold WNS at BC %.0f ps, %d DRC violations" \
        $setup $hold $violations]

# Slack at both corners, and the size without fill and tap cells
foreach corner {WC BC} {
  puts [format "%s setup WNS %.0f ps TNS %.0f ps, hold WNS %.0f ps TNS %.0f ps" $corner \
          [sta::worst_slack -corner $corner -max] [sta::total_negative_slack -corner $corner -max] \
          [sta::worst_slack -corner $corner -min] [sta::total_negative_slack -corner $corner -min]]
}

# Insertion delay of the clock tree, which the port delays follow through the reference flop
foreach corner {WC BC} {
  puts "Clock tree insertion delay at $corner"
  report_clock_latency -clock core_clock -scene $corner -digits 0
}

set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  incr cells
}
puts "$cells cells, $macros of them macros"
report_design_area
if {$setup < 0} {
  lappend failures "setup slack [format %.0f $setup] ps"
}
if {$hold < 0} {
  lappend failures "hold slack [format %.0f $hold] ps"
}

report_checks -path_delay max -corner WC -digits 0 > $::env(REPORTS_DIR)/6_signoff_setup.txt
report_checks -path_delay min -corner BC -digits 0 > $::env(REPORTS_DIR)/6_signoff_hold.txt

if {[llength $failures] > 0} {
  error "layout fails: [join $failures {, }]"
}
puts "layout passes"
