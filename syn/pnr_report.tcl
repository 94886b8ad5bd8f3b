set script_dir [file dirname [file normalize [info script]]]
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc

# The extracted parasitics of the final step replace the estimates.
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

source [file join $script_dir stages.tcl]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "PNR slack corner $corner check $check none"
      continue
    }
    set path_end [lindex $paths 0]
    set slack [sta::time_sta_ui [$path_end slack]]
    set end [get_full_name [$path_end pin]]
    set start [start_name $path_end]
    set failing [llength [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]]
    puts [format "PNR slack corner %s check %s slack %.1f failing %d start %s end %s" $corner $check \
      $slack $failing $start $end]
  }
}

# SIZE
# Fillers and tap cells are left out of the count and the area.
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set area [expr {$area / double([$block getDbUnitsPerMicron]) ** 2}]
puts [format "PNR size cells %d macros %d area %.1f" $cells $macros $area]

# ROUTING
# Power nets and nets with fewer than two pins need no signal route.
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts "PNR routing nets $nets routed $routed"

# STAGES AT THE SLOW CORNER
report_stages WC
