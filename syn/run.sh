#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: syn/run.sh synth|timing|place|place-timing|pnr|pnr-timing BUILD_DIR" >&2
  exit 2
}

[ $# -eq 2 ] || usage
mode=$1
mkdir -p "$2"
out=$(cd "$2" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
design=${DESIGN_NAME:-ctg_rsp_head}
file_list=${CTG_FILE_LIST:-$root/rtl/head.f}

[ -n "${FLOW_HOME:-}" ] || { echo "syn: FLOW_HOME is not set" >&2; exit 1; }
[ -f "$file_list" ] || { echo "syn: file list $file_list not found" >&2; exit 1; }

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out" NUM_CORES="${NUM_CORES:-3}"
  DESIGN_NAME="$design" CTG_FILE_LIST="$file_list")

flow_var() {
  "${flow[@]}" "print-$1" | sed -n "s/^$1: //p"
}

# SYNTHESIS
run_synth() {
  local start
  mkdir -p "$out/sta"
  start=$(date +%s)
  "${flow[@]}" clean_synth > "$out/make_synth.log" 2>&1
  if ! "${flow[@]}" synth >> "$out/make_synth.log" 2>&1; then
    tail -40 "$out/make_synth.log"
    echo "syn: make synth failed, see $out/make_synth.log" >&2
    exit 1
  fi
  echo "synth_seconds $(($(date +%s) - start))" > "$out/sta/run_time.txt"
}

# TIMING AND REPORT
run_timing() {
  local results reports logs sta
  results=$(flow_var RESULTS_DIR)
  reports=$(flow_var REPORTS_DIR)
  logs=$(flow_var LOG_DIR)
  sta=$out/sta
  mkdir -p "$sta"
  [ -f "$results/1_synth.sdc" ] || { echo "syn: no synthesis results in $results" >&2; exit 1; }

  # RAMs above 4,096 bits must have gone to macros. Only ROMs may remain as inferred memories.
  python3 - "$results/mem.json" > "$sta/memories.txt" <<'EOF'
import json
import sys

for module in json.load(open(sys.argv[1]))["modules"].values():
    for name, cell in module["cells"].items():
        if cell["type"].startswith("$mem"):
            parameters = {key: int(value, 2) for key, value in cell["parameters"].items()
                          if key in ("SIZE", "WIDTH", "WR_PORTS")}
            bits = parameters["SIZE"] * parameters["WIDTH"]
            kind = "ram" if parameters["WR_PORTS"] else "rom"
            if bits > 4096:
                print(kind, parameters["SIZE"], parameters["WIDTH"], bits, name.split(".$")[0])
EOF

  # Instance paths of the flattened netlist and the module each one instantiates
  yosys -q -p "read_rtlil $results/1_1_yosys_canonicalize.rtlil; hierarchy -top $design;
    delete t:\$*; opt_clean -purge; write_json $sta/hierarchy.json"
  python3 - "$sta/hierarchy.json" "$design" > "$sta/instances.txt" <<'EOF'
import json
import sys

modules = json.load(open(sys.argv[1]))["modules"]


def walk(module, path):
    for name, cell in modules[module]["cells"].items():
        if cell["type"] in modules and not cell["type"].startswith("$"):
            instance = f"{path}.{name}" if path else name
            print(instance, cell["type"].split("$")[0])
            walk(cell["type"], instance)


walk(sys.argv[2], "")
EOF

  # Timing before placement uses ideal clocks and no wires.
  cat > "$sta/synth_timing.tcl" <<EOF
define_corners WC BC
foreach lib {$(flow_var WC_LIB_FILES)} { read_liberty -corner WC \$lib }
foreach lib {$(flow_var BC_LIB_FILES)} { read_liberty -corner BC \$lib }
read_verilog $results/1_2_yosys.v
link_design $design
read_sdc $results/1_synth.sdc
set sta_recovery_removal_checks_enabled 1
set design $design
set instance_file $sta/instances.txt
EOF
  cat >> "$sta/synth_timing.tcl" <<'EOF'

set owners [dict create]
set file [open $instance_file]
while {[gets $file line] >= 0} {
  dict set owners [lindex [split $line] 0] [lindex [split $line] 1]
}
close $file

# Module instance that holds a flop, macro or port, from the flattened name
proc owner {pin} {
  global owners design
  set name [string map {\\ {}} [regsub {/[^/]*$} [get_full_name $pin] {}]]
  set parts [split [string map {/ .} $name] .]
  for {set count [expr {[llength $parts] - 1}]} {$count > 0} {incr count -1} {
    set prefix [join [lrange $parts 0 [expr {$count - 1}]] .]
    if {[dict exists $owners $prefix]} {
      return "[dict get $owners $prefix] $prefix"
    }
  }
  return "$design ."
}

proc worst {selection corner delay} {
  set paths [find_timing_paths {*}$selection -corner $corner -path_delay $delay \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

# Paths from the reset synchronizers, or from the reset ports of a unit run, recovery and
# removal at the clear pins included, run through nets that are not buffered until
# placement, so they are counted here and then left out of the figures below. The placed and
# routed runs time them with the built reset trees.
set reset_sources [get_ports -quiet {adc_rst_n core_rst_n rst_n}]
dict for {instance module} $owners {
  if {$module eq "ctg_rst_sync"} {
    lappend reset_sources {*}[get_cells "$instance.*"]
  }
}

puts "== reset paths"
puts "reset_sources [llength $reset_sources]"
if {[llength $reset_sources] > 0} {
  set reset_paths [find_timing_paths -from $reset_sources -corner WC -path_delay max \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  puts "reset_failing [llength $reset_paths]"
  puts "reset_worst [worst [list -from $reset_sources] WC max]"
  puts "reset_removal_worst [worst [list -from $reset_sources] BC min]"
  set_false_path -from $reset_sources
}

set clocks [lmap clock [all_clocks] {get_name $clock}]
set groups {}
foreach clock $clocks {
  lappend groups $clock [list -path_group $clock]
}
foreach from $clocks {
  foreach to $clocks {
    if {$from ne $to} {
      lappend groups "$from->$to" [list -from [get_clocks $from] -to [get_clocks $to]]
    }
  }
}

puts "== clocks"
foreach clock [all_clocks] {
  puts "clock [get_name $clock] [get_property $clock period]"
}

puts "== setup"
foreach {name selection} $groups {
  foreach corner {WC BC} {
    puts "setup $name $corner [worst $selection $corner max]"
  }
}

puts "== hold"
foreach {name selection} $groups {
  foreach corner {WC BC} {
    puts "hold $name $corner [worst $selection $corner min]"
  }
}

# Largest fanout along a path. Synthesis leaves high-fanout nets unbuffered, so such a path
# is slower here than it will be once the placer has buffered it.
proc largest_fanout {path} {
  set largest 0
  foreach point [get_property $path points] {
    set net [get_nets -quiet -of_objects [get_property $point pin]]
    if {[llength $net] == 1} {
      set largest [expr {max($largest, [llength [get_pins -of_objects $net]] - 1)}]
    }
  }
  return $largest
}

puts "== failing setup paths"
set failing [find_timing_paths -corner WC -path_delay max -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
foreach path $failing {
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  puts [format "failing %.1f | %s | %s | %s | %s | fanout %d" [get_property $path slack] \
    [get_full_name $start] [owner $start] [get_full_name $end] [owner $end] \
    [largest_fanout $path]]
}
puts "failing_count [llength $failing]"

puts "== critical paths"
foreach {name selection} $groups {
  puts "critical $name"
  report_checks {*}$selection -corner WC -path_delay max -group_path_count 3 \
    -format full -fields {fanout cap slew} -digits 1
}

puts "== checks"
check_setup -verbose -no_clock -no_input_delay -unconstrained_endpoints -multiple_clock \
  -loops -generated_clocks
puts "checks_done"

puts "== end"
EOF
  sta -no_init -no_splash -exit "$sta/synth_timing.tcl" > "$sta/timing.rpt" 2>&1 || {
    tail -20 "$sta/timing.rpt"
    echo "syn: timing report failed, see $sta/timing.rpt" >&2
    exit 1
  }
  cp "$reports/synth_stat.txt" "$sta/synth_stat.txt"
  cp "$logs/1_2_yosys.log" "$sta/yosys.log"

  "$root/syn/report.sh" "$sta" | tee "$out/summary.txt"
}

# PLACEMENT
# Floorplan, global placement, repair_design, detailed placement and the flow's
# repair_timing after placement, then timing with placement parasitics. Clocks are still
# ideal, because no clock tree is built.
run_place() {
  local start results
  mkdir -p "$out/place"
  start=$(date +%s)
  "${flow[@]}" clean_synth clean_floorplan clean_place > "$out/make_place.log" 2>&1
  if ! "${flow[@]}" place_repair_timing >> "$out/make_place.log" 2>&1; then
    tail -40 "$out/make_place.log"
    echo "syn: placement of $design failed, see $out/make_place.log" >&2
    exit 1
  fi
  results=$(flow_var RESULTS_DIR)
  [ -f "$results/3_6_place_repair_timing.odb" ] || { echo "syn: no placed design" >&2; exit 1; }
  echo "place_seconds $(($(date +%s) - start))" > "$out/place/run_time.txt"
  run_place_timing
}

run_place_timing() {
  if ! "${flow[@]}" run RUN_SCRIPT="$root/syn/place_timing.tcl" RUN_LOG_NAME_STEM=place_timing \
    > "$out/place/timing.rpt" 2>&1; then
    tail -20 "$out/place/timing.rpt"
    echo "syn: timing after placement failed, see $out/place/timing.rpt" >&2
    exit 1
  fi
  cp "$(flow_var REPORTS_DIR)/synth_stat.txt" "$out/place/synth_stat.txt"
  "$root/syn/report_place.sh" "$out/place" | tee "$out/place_summary.txt"
}

# PLACEMENT AND ROUTING
# The whole flow through clock tree synthesis, global and detailed routing, fill and the
# flow's final report, which extracts parasitics with OpenRCX. Timing is then taken with the
# propagated clock tree and the extracted SPEF.
run_pnr() {
  local start results logs hook violations
  mkdir -p "$out/pnr"
  start=$(date +%s)

  # The flow's repair after clock tree synthesis stops with an error once its buffers reach
  # 20% of the instances. The run skips it and repairs in the flow's post-CTS hook with a
  # budget of 40%, then legalizes again as the flow does.
  hook=$out/pnr/cts_repair.tcl
  cat > "$hook" <<'EOF'
repair_timing_helper -max_buffer_percent 40
detailed_placement
check_placement -verbose
EOF

  "${flow[@]}" clean_all > "$out/make_pnr.log" 2>&1
  if ! "${flow[@]}" SKIP_CTS_REPAIR_TIMING=1 POST_CTS_TCL="$hook" finish \
    >> "$out/make_pnr.log" 2>&1; then
    tail -40 "$out/make_pnr.log"
    echo "syn: placement and routing of $design failed, see $out/make_pnr.log" >&2
    exit 1
  fi
  results=$(flow_var RESULTS_DIR)
  logs=$(flow_var LOG_DIR)
  for file in 6_final.odb 6_final.sdc 6_final.spef; do
    [ -f "$results/$file" ] || { echo "syn: no $file after the flow" >&2; exit 1; }
  done

  # Violations left after the last iteration of detailed routing
  violations=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$logs/5_2_route.log" | tail -1)
  [ -n "$violations" ] || { echo "syn: no violation count in $logs/5_2_route.log" >&2; exit 1; }
  {
    echo "pnr_seconds $(($(date +%s) - start))"
    echo "commit $(git -C "$root" describe --always --dirty --abbrev=7)"
    echo "route_violations $violations"
  } > "$out/pnr/run_time.txt"
  run_pnr_timing
}

run_pnr_timing() {
  if ! CTG_TIMING_STAGE=route "${flow[@]}" run RUN_SCRIPT="$root/syn/place_timing.tcl" \
    RUN_LOG_NAME_STEM=pnr_timing > "$out/pnr/timing.rpt" 2>&1; then
    tail -20 "$out/pnr/timing.rpt"
    echo "syn: timing after routing failed, see $out/pnr/timing.rpt" >&2
    exit 1
  fi
  cp "$(flow_var REPORTS_DIR)/synth_stat.txt" "$out/pnr/synth_stat.txt"
  "$root/syn/report_place.sh" "$out/pnr" | tee "$out/pnr_summary.txt"
}

case $mode in
  synth)
    run_synth
    run_timing
    ;;
  timing) run_timing ;;
  place) run_place ;;
  place-timing) run_place_timing ;;
  pnr) run_pnr ;;
  pnr-timing) run_pnr_timing ;;
  *) usage ;;
esac
