# CLOCKS
# ASAP7 Liberty time is in picoseconds. The flow hands the first clock period in this file
# to ABC, so core_clk comes first and its period stays a literal.
# The same file constrains the whole build and each unit run on its own. ctg_bfp and ctg_out
# name their core clock port clk, units without an ADC side have no adc_clk port, and a
# reduced run of the halfband filter has adc_clk alone.
set ctg_design [current_design]
set core_clock_port ""
foreach port {core_clk clk} {
  if {$core_clock_port eq "" && [llength [get_ports -quiet $port]] > 0} {
    set core_clock_port $port
  }
}
set has_core_clock [expr {$core_clock_port ne ""}]
set has_adc_clock [expr {[llength [get_ports -quiet adc_clk]] > 0}]

if {$has_core_clock} {
  create_clock -name core_clk -period 2604 [get_ports $core_clock_port]
}
if {$has_adc_clock} {
  create_clock -name adc_clk -period 20000 [get_ports adc_clk]
}

set core_period 2604.0
set adc_period 20000.0
if {$has_core_clock} {
  set core_period [get_property [get_clocks core_clk] period]
}
if {$has_adc_clock} {
  set adc_period [get_property [get_clocks adc_clk] period]
}

# The two clocks come from unrelated sources. The groups carry -allow_paths because OpenSTA
# otherwise drops every set_max_delay between them, and every crossing is bounded below.
set has_crossings [expr {$has_core_clock && $has_adc_clock}]
if {$has_crossings} {
  set_clock_groups -asynchronous -allow_paths -group core_clk -group adc_clk
}

# PORT GROUPS
# Ports not named as ADC-domain ports belong to the core domain. The tmg_adc ports are the
# ADC side of ctg_tmg and ctg_adc in unit runs.
proc ctg_ports_matching {ports patterns} {
  set matched {}
  foreach port $ports {
    foreach pattern $patterns {
      if {[string match $pattern [get_full_name $port]]} {
        lappend matched $port
        break
      }
    }
  }
  return $matched
}

proc ctg_ports_except {ports patterns} {
  set kept {}
  foreach port $ports {
    if {[llength [ctg_ports_matching [list $port] $patterns]] == 0} {
      lappend kept $port
    }
  }
  return $kept
}

set adc_port_patterns {}
if {$has_adc_clock} {
  set adc_port_patterns {adc_lane_i* adc_lane_q* time_ns* sync_in sync_out mmic_* tmg_adc_*}
}
if {!$has_core_clock} {
  set adc_port_patterns {*}
}
set reset_port_patterns {adc_rst_n core_rst_n rst_n}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set adc_inputs [ctg_ports_matching $inputs $adc_port_patterns]
set adc_outputs [ctg_ports_matching $outputs $adc_port_patterns]
set core_inputs [ctg_ports_except $inputs [concat $adc_port_patterns $reset_port_patterns]]
set core_outputs [ctg_ports_except $outputs $adc_port_patterns]

# PORT DELAYS
# The SoC is assumed to launch and capture every port in a flop on the same balanced clock
# tree as the block, with only top-level wiring between. Its clock-to-output or setup plus
# that wiring takes at most 30% of the period, which leaves 70% to the block. At least 5% of
# the period passes before an input changes. The neighbour's hold time on an output is taken
# as covered by the wiring, so the output minimum is zero.
# Each port delay is taken from the clock at one register of the block (-reference_pin), so
# that after clock tree synthesis the neighbour's flop sees the tree's insertion delay as the
# block's own flops do. Taken from the clock port, every input would miss hold by the whole
# insertion delay, which no SoC with a balanced tree sees. Before clock tree synthesis the
# register's clock is ideal and the delays are those of the clock port. Macros are not used
# as the reference, because their clock pins sit at a different depth of the tree, and
# neither are the falling-edge flops in front of the packet buffer of ctg_out.
set io_max 0.30
set io_min 0.05

proc ctg_reference_pin {clock} {
  foreach pin [all_registers -rise_clock [get_clocks $clock] -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {![string match fake* [get_property $cell ref_name]]} {
      return $pin
    }
  }
  error "constraint.sdc: no rising-edge register clocked by $clock for the port delays"
}

proc ctg_port_delays {clock period io_max io_min inputs outputs} {
  set reference [ctg_reference_pin $clock]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -reference_pin $reference -max [expr {$io_max * $period}] $inputs
    set_input_delay -clock $clock -reference_pin $reference -min [expr {$io_min * $period}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -reference_pin $reference -max [expr {$io_max * $period}] $outputs
    set_output_delay -clock $clock -reference_pin $reference -min 0.0 $outputs
  }
}

if {$has_adc_clock} {
  ctg_port_delays adc_clk $adc_period $io_max $io_min $adc_inputs $adc_outputs
}
if {$has_core_clock} {
  ctg_port_delays core_clk $core_period $io_max $io_min $core_inputs $core_outputs
}

# RESETS
# Both resets assert asynchronously and are released through the reset synchronizer of their
# own domain. In a build the reset ports feed only those synchronizers and the synchronizers
# that sample a reset as data, so no path from them has a cycle relationship to either clock.
# A unit takes its resets from the synchronizer outputs, so in a unit run the reset ports are
# timed like other inputs and recovery and removal at the clear pins are checked from them.
# Both resets also clear flops of the other domain (the two sides of a crossing FIFO), where
# the crossing bound of one core period applies. The budget outside the unit is therefore
# taken from the core period for both ports, because 30% of the ADC period alone would
# exceed that bound.
set reset_ports [get_ports -quiet {adc_rst_n core_rst_n rst_n}]
set is_build [string match ctg_rsp_* $ctg_design]
foreach port $reset_ports {
  set clock [expr {(([get_full_name $port] eq "adc_rst_n" && $has_adc_clock) || !$has_core_clock) \
    ? "adc_clk" : "core_clk"}]
  set period [expr {$clock eq "adc_clk" ? $adc_period : $core_period}]
  if {$is_build} {
    set_input_delay -clock $clock -max [expr {$io_max * $period}] $port
    set_input_delay -clock $clock -min [expr {$io_min * $period}] $port
  } else {
    ctg_port_delays $clock [expr {min($period, $core_period)}] $io_max $io_min [list $port] {}
  }
}
if {$is_build} {
  set_false_path -from $reset_ports
}

# CROSSINGS
# Every crossing ends in a two-flop synchronizer or in a register loaded by a synchronized
# control, such as the read register of an asynchronous FIFO. One core period is the default
# bound. It keeps the bits of a gray pointer within one cycle of each other and every bus
# well inside the synchronizer delay of its control. Hold is meaningless between unrelated
# clocks and is not checked across. OpenSTA has no -datapath_only, and -ignore_clock_latency
# with the hold false paths gives the same bound.
if {$has_crossings} {
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks core_clk] -to [get_clocks adc_clk]
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks adc_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks adc_clk]
  set_false_path -hold -from [get_clocks adc_clk] -to [get_clocks core_clk]
}

# The buses below cross without a synchronizer. Each is held stable from before its control
# is launched until the destination loads it, more than one ADC period later, so one ADC
# period bounds them. Synthesis names a register after the net it drives, so the exceptions
# take the registers of one module instance itself and leave out the synchronizers below
# it. A build keeps each unit as a module, so the boundary of the unit instance may appear
# as a hierarchy divider, escaped or not, instead of a dot. An instance without registers
# stops the flow, so no exception lapses silently.
proc ctg_own_registers {instance} {
  set prefixes [list $instance]
  set dots [regexp -all -indices -inline {\.} $instance]
  foreach dot $dots {
    set position [lindex $dot 0]
    foreach divider {/ \\/} {
      lappend prefixes [string replace $instance $position $position $divider]
    }
  }
  set registers {}
  foreach prefix $prefixes {
    set plain [string map {\\ {}} $prefix]
    foreach cell [get_cells -quiet "$prefix.*"] {
      set name [string map {\\ {}} [get_full_name $cell]]
      set local [string range $name [string length "$plain."] end]
      if {[string first . $local] < 0 && [string first / $local] < 0} {
        lappend registers $cell
      }
    }
    if {[llength $registers] > 0} {
      return $registers
    }
  }
  error "constraint.sdc: no registers in $instance"
}

# The timing engine is u_front.u_tmg in a build and the top in a ctg_tmg unit run. Other
# unit runs have no such buses.
set tmg_prefix ""
set has_tmg_buses [expr {$ctg_design eq "ctg_tmg"}]
if {[string match ctg_rsp_* $ctg_design]} {
  set tmg_prefix u_front.u_tmg.
  set has_tmg_buses 1
}

if {$has_tmg_buses} {
  # The configuration bank is frozen while APPLY is pending, and the receiver copies it once
  # the apply toggle has passed its synchronizer.
  set_max_delay -ignore_clock_latency $adc_period -from [get_clocks core_clk] \
    -to [ctg_own_registers ${tmg_prefix}u_receiver]

  # The frame report and engine generation are loaded an ADC cycle before their event toggles
  # and hold until the next event. The core loads them once the toggle has passed its
  # synchronizer.
  set_max_delay -ignore_clock_latency $adc_period -from [get_clocks adc_clk] \
    -to [ctg_own_registers ${tmg_prefix}u_report]
}
