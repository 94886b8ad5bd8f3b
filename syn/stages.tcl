# The pins of a path run from its end to its start. A path launched by a flop
# begins at the clock port and runs through the clock tree, if there is one,
# to the flop's clock pin.
proc start_index {path_end} {
  global register_clock_pins
  if {![info exists register_clock_pins]} {
    set register_clock_pins [dict create]
    foreach pin [all_registers -edge_triggered -clock_pins] {
      dict set register_clock_pins [get_full_name $pin] 1
    }
  }
  set pins [[$path_end path] pins]
  set last [expr {[llength $pins] - 1}]
  set first [lindex $pins $last]
  if {[$first is_top_level_port] && [sta::is_clock_src $first]} {
    for {set index [expr {$last - 1}]} {$index >= 0} {incr index -1} {
      if {[dict exists $register_clock_pins [get_full_name [lindex $pins $index]]]} {
        return $index
      }
    }
  }
  return $last
}

proc start_pin {path_end} {
  return [lindex [[$path_end path] pins] [start_index $path_end]]
}

proc start_name {path_end} {
  set pin [start_pin $path_end]
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [$pin instance]]
}

proc logic_depth {path_end} {
  set instances {}
  foreach pin [lrange [[$path_end path] pins] 0 [start_index $path_end]] {
    if {![$pin is_top_level_port]} {
      set name [get_full_name [$pin instance]]
      if {[lsearch -exact $instances $name] < 0} {
        lappend instances $name
      }
    }
  }
  set depth [llength $instances]
  if {![[$path_end pin] is_top_level_port]} {
    incr depth -1
  }
  if {![[start_pin $path_end] is_top_level_port]} {
    incr depth -1
  }
  return $depth
}

# STAGES
# Worst path into the registers of each pipeline stage named in the
# microarchitecture notes. A stage is listed for the whole design or for a run
# of its own unit, under the instance path or at the top.
set stages {
  {s1a qdc_scheduler u_scheduler {^(u_(rq|wq)_select[./].*_s1a_o|part_\w+_s1a_q)}}
  {s1b qdc_scheduler u_scheduler {^sched_(col|row)_pick_o\[}}
  {s2 qdc_timing_checker u_timing_checker
    {^(g_bank|g_rank|u_bus_timer|tc_issue_o|tc_bank_state_o|carry_busy_q|maint_issued_q|rank_touched_q)}}
  {rq_row_hit qdc_read_queue u_read_queue {^u_row_hit[./]}}
  {wq_row_hit qdc_write_queue u_write_queue {^u_row_hit[./]}}
  {acct_order qdc_part_acct u_part_acct {^u_order[./]}}
  {acct_other qdc_part_acct u_part_acct {^(?!u_order[./])}}
  {enc_s1 qdc_ecc_enc u_ecc_enc {^\w+_s1_q}}
  {enc_s2 qdc_ecc_enc u_ecc_enc {^enc_phy_}}
  {dec_s1 qdc_ecc_dec u_ecc_dec {^\w+_s1_q}}
  {dec_s2 qdc_ecc_dec u_ecc_dec {^dec_}}
}

proc report_stages {corner} {
  global stages
  set data_pins [all_registers -edge_triggered -data_pins]
  foreach stage $stages {
    lassign $stage label unit instance pattern
    if {$::env(DESIGN_NAME) eq $unit} {
      set prefix ""
    } elseif {$::env(DESIGN_NAME) eq "qdc_ddrc"} {
      set prefix "$instance/"
    } else {
      continue
    }
    set pins {}
    foreach pin $data_pins {
      set name [get_full_name $pin]
      if {$prefix ne ""} {
        if {[string first $prefix $name] != 0} {
          continue
        }
        set name [string range $name [string length $prefix] end]
      }
      if {[regexp $pattern $name]} {
        lappend pins $pin
      }
    }
    if {[llength $pins] == 0} {
      puts "STAGE $label no registers"
      continue
    }
    set path_end [lindex [find_timing_paths -path_delay max -scenes $corner -to $pins \
      -group_path_count 1 -sort_by_slack] 0]
    puts [format "STAGE %s registers %d slack %.1f start %s end %s depth %d" $label [llength $pins] \
      [sta::time_sta_ui [$path_end slack]] [start_name $path_end] [get_full_name [$path_end pin]] \
      [logic_depth $path_end]]
  }
}
