# Times are in picoseconds, the unit of the ASAP7 libraries.

# CLOCKS
set clk_period 3077
set pclk_period 10000

set clk_port [get_ports -quiet {clk clk_i}]
set pclk_port [get_ports -quiet {pclk pclk_i}]

create_clock -name clk -period $clk_period $clk_port
if {[llength $pclk_port] > 0} {
  create_clock -name pclk -period $pclk_period $pclk_port
}

# PORT DELAYS
# Inputs arrive from a flop of the same clock outside the block, and outputs
# go to one. The minimum output delay is negative to leave a hold margin at
# the receiving flop.
set input_max_fraction 0.20
set input_min_fraction 0.05
set output_max_fraction 0.20
set output_min_fraction -0.02

set apb_patterns {s_apb_* prst_ni psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i* prdata_o* pready_o pslverr_o}

proc on_apb_side {name} {
  global apb_patterns pclk_port
  if {[llength $pclk_port] == 0} {
    return 0
  }
  foreach pattern $apb_patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set clock_names {clk clk_i pclk pclk_i}
foreach direction {input output} {
  set core_$direction {}
  set apb_$direction {}
}
foreach port [all_inputs] {
  set name [get_name $port]
  if {[lsearch -exact $clock_names $name] >= 0} {
    continue
  }
  if {[on_apb_side $name]} {
    lappend apb_input $port
  } else {
    lappend core_input $port
  }
}
foreach port [all_outputs] {
  if {[on_apb_side [get_name $port]]} {
    lappend apb_output $port
  } else {
    lappend core_output $port
  }
}

# PORT CLOCK
# At the top level the flops on the far side of a unit's ports hang off the same
# clock tree as its own flops. Port delays are therefore taken from the clock at
# one of the unit's flops, so that once clocks are propagated the tree's
# insertion delay applies to both ends of a port path. Taken from the clock
# port, every port-fed flop of a deep tree fails hold by that delay. A clock
# without flops (the virtual clock of a unit without a clock port) keeps its
# ideal edge.
proc reference_option {clock} {
  set pins [all_registers -clock $clock -edge_triggered -clock_pins]
  if {[llength $pins] == 0} {
    return {}
  }
  return [list -reference_pin [lindex $pins 0]]
}

proc port_delays {clock period inputs outputs} {
  global input_max_fraction input_min_fraction output_max_fraction output_min_fraction
  set reference [reference_option $clock]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock {*}$reference -max [expr {$period * $input_max_fraction}] $inputs
    set_input_delay -clock $clock {*}$reference -min [expr {$period * $input_min_fraction}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock {*}$reference -max [expr {$period * $output_max_fraction}] $outputs
    set_output_delay -clock $clock {*}$reference -min [expr {$period * $output_min_fraction}] $outputs
  }
}

port_delays clk $clk_period $core_input $core_output
port_delays pclk $pclk_period $apb_input $apb_output

# READY OUTPUTS
# ARREADY, AWREADY, WREADY and the partition ready vectors leave from flops, and
# the mesh decides what to present from them in the same cycle. They get the
# larger share of the cycle outside the block, which also makes any path from an
# input port to them fail timing.
set ready_output_max_fraction 0.60
set ready_ports [get_ports -quiet {s_axi_arready s_axi_awready s_axi_wready rd_part_ready* wr_part_ready*}]
if {[llength $ready_ports] > 0} {
  set reference [reference_option clk]
  set_output_delay -clock clk {*}$reference -max [expr {$clk_period * $ready_output_max_fraction}] $ready_ports
  set_output_delay -clock clk {*}$reference -min [expr {$clk_period * $output_min_fraction}] $ready_ports
}

# CLOCK CROSSING
# The only paths between clk and pclk are the register block's handshake
# signals, apb_regs_* into the core and regs_apb_* back to the APB side. Each
# side samples the data only after a request or acknowledge has passed its
# two-flop synchronizer, and the data is held for the whole handshake, so the
# data needs to settle within one clk period and the phase of the two clocks
# does not matter. OpenSTA has no -datapath_only, so -ignore_clock_latency is
# used for the same meaning.
if {[llength $pclk_port] > 0} {
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $clk_period
  # The same holding leaves no hold relation across the crossing. Without
  # these, OpenSTA would check hold between unrelated edges of the two clocks.
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
}
