source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are not buffered before placement, so only data pins are timed.
set sta_recovery_removal_checks_enabled 0

set corner WC
set endpoint_limit 100000

source [file join [file dirname [info script]] stages.tcl]

# WORST PATHS
report_checks -path_delay max -scenes $corner -group_path_count 3 -fields {fanout cap slew} -digits 1
report_checks -path_delay max -scenes $corner -group_path_count 30 -endpoint_path_count 1 \
  -format end -digits 1

# CLOCK CROSSING
# List the registers that start a path between the clocks, bit indexes
# dropped, to show that the crossing exception covers the handshake only.
if {[llength [get_clocks -quiet pclk]] > 0} {
  foreach {launch capture} {pclk clk clk pclk} {
    set starts {}
    foreach path_end [find_timing_paths -path_delay max -scenes $corner -from [get_clocks $launch] \
                        -to [get_clocks $capture] -group_path_count $endpoint_limit -endpoint_path_count 1] {
      set name [start_name $path_end]
      regsub -all {\[[0-9]+\]} $name {} name
      if {[lsearch -exact $starts $name] < 0} {
        lappend starts $name
      }
    }
    puts "CROSSING $launch to $capture from: [lsort $starts]"
  }
}

report_stages $corner

# SUMMARY
set cells [get_cells *]
set macros [get_cells -quiet -filter "ref_name=~fake*" *]

set failing [find_timing_paths -path_delay max -scenes $corner -group_path_count $endpoint_limit \
  -endpoint_path_count 1 -slack_max 0]
set total_negative 0.0
foreach path_end $failing {
  set total_negative [expr {$total_negative + [sta::time_sta_ui [$path_end slack]]}]
}

set worst [lindex [find_timing_paths -path_delay max -scenes $corner -group_path_count 1 -sort_by_slack] 0]
set worst_slack [sta::time_sta_ui [$worst slack]]

puts [format "SUMMARY design %s corner %s cells %d macros %d wns %.1f tns %.1f failing_endpoints %d" \
  $::env(DESIGN_NAME) $corner [llength $cells] [llength $macros] $worst_slack $total_negative [llength $failing]]
puts [format "WORST slack %.1f start %s end %s depth %d" \
  $worst_slack [start_name $worst] [get_full_name [$worst pin]] [logic_depth $worst]]
