#!/usr/bin/env bash
set -euo pipefail

[ $# -eq 1 ] || { echo "usage: syn/report.sh STA_DIR" >&2; exit 2; }
sta=$1
timing=$sta/timing.rpt
stat=$sta/synth_stat.txt
status=0

fail() {
  echo "FAIL: $*"
  status=1
}

for file in "$timing" "$stat" "$sta/run_time.txt"; do
  [ -s "$file" ] || fail "missing or empty $file"
done
[ -f "$sta/memories.txt" ] || fail "missing $sta/memories.txt"
[ $status -eq 0 ] || exit 1

for section in "reset paths" clocks setup hold "failing setup paths" "critical paths" checks end; do
  grep -qx "== $section" "$timing" || fail "timing report has no section '$section'"
done

# RUN
echo "make target: synth ($(awk '/^synth_seconds/ {print $2}' "$sta/run_time.txt") s of synthesis)"
echo "timing: OpenSTA on the synthesized netlist at WC and BC, ideal clocks, no wires, data pins"
echo "not run here: floorplan, placement, clock tree, routing, timing after layout (make place takes one unit through placement)"

# CELLS AND MACROS
# A build keeps its units as modules, and the totals are then in the design hierarchy
# section of the statistics. A flat netlist has one section.
if grep -q '^=== design hierarchy ===' "$stat"; then
  totals=$(sed -n '/^=== design hierarchy ===/,$p' "$stat")
else
  totals=$(cat "$stat")
fi
cells=$(echo "$totals" | awk '/^ *[0-9]+ +[0-9.eE+-]+ +cells$/ {print $1; exit}')
area=$(echo "$totals" | awk '/^ *Chip area for (top )?module/ {print $NF; exit}')
[ -n "$cells" ] || fail "no cell count in $stat"
[ -n "$area" ] || fail "no chip area in $stat"
macros=$(echo "$totals" | awk '$NF ~ /^fake(ram|regfile)/ {count += $1} END {print count + 0}')
echo "cells: $cells"
echo "area: $area um^2"
echo "macros: $macros"
echo "$totals" | awk '$NF ~ /^fake(ram|regfile)/ {printf "  %s x %s\n", $NF, $1}'

# PER UNIT
# Cells and area of each kept unit including everything below it, and its macros. A unit is
# flattened inside, so its own chip area line holds its whole area. The rest is the top-level
# glue (reset synchronizers and port logic).
if grep -q '^=== design hierarchy ===' "$stat"; then
  echo "per unit: instance, module, cells, area um^2, macros"
  awk '
    /^=== design hierarchy ===/ {hier = 1; block = 0; next}
    /^=== / {hier = 0; split($2, name, "$"); module = $2; next}
    !hier && $NF ~ /^fake(ram|regfile)/ {macros[module] += $1}
    /^ *Chip area for module/ {exact[substr($5, 3, length($5) - 4)] = $NF}
    /^ *Chip area for top module/ {top_area = $NF}
    hier && /\+----------Count/ {block++; next}
    hier && block == 1 && /^ *[0-9]+ +[0-9.eE+-]+ +[^ ]+$/ {
      order[++count] = $3; unit_cells[$3] = $1; unit_area[$3] = $2
    }
    END {
      top = order[1]
      for (k = 2; k <= count; k++) {
        module = order[k]; split(module, part, "$")
        instance = part[2]; sub(/^[^.]*\./, "", instance)
        printf "  %-14s %-10s %10d %12.1f %6d\n", instance, part[1], unit_cells[module],
          exact[module], macros[module]
        rest_cells += unit_cells[module]; rest_area += exact[module]
      }
      printf "  %-14s %-10s %10d %12.1f %6d\n", ".", "top level", unit_cells[top] - rest_cells,
        top_area - rest_area, macros[top]
    }' "$stat"
fi

# MEMORIES
if grep -q '^ram' "$sta/memories.txt"; then
  fail "RAM above 4,096 bits left to flops:"
  grep '^ram' "$sta/memories.txt"
fi
echo "ROMs above 4,096 bits: $(grep -c '^rom' "$sta/memories.txt" || true)"

# SLACK
clocks=$(awk '/^clock / {print $2}' "$timing")
[ -n "$clocks" ] || fail "no clocks in $timing"
groups=$clocks
for from in $clocks; do
  for to in $clocks; do
    [ "$from" = "$to" ] || groups="$groups $from->$to"
  done
done
for kind in setup hold; do
  for group in $groups; do
    for corner in WC BC; do
      slack=$(awk -v kind=$kind -v group="$group" -v corner=$corner \
        '$1 == kind && $2 == group && $3 == corner {print $4}' "$timing")
      case $kind:$group:$slack in
        hold:*-\>*:none) echo "worst hold slack $group $corner: not checked across clocks" ;;
        *:none | *:) fail "no $kind slack for $group at $corner" ;;
        *) echo "worst $kind slack $group $corner: $slack ps" ;;
      esac
    done
  done
done

reset_sources=$(awk '/^reset_sources/ {print $2}' "$timing")
[ -n "$reset_sources" ] || fail "reset path section incomplete"
if [ "${reset_sources:-0}" != 0 ]; then
  reset_failing=$(awk '/^reset_failing/ {print $2}' "$timing")
  reset_worst=$(awk '/^reset_worst/ {print $2}' "$timing")
  reset_removal=$(awk '/^reset_removal_worst/ {print $2}' "$timing")
  [ -n "$reset_failing" ] && [ -n "$reset_worst" ] && [ -n "$reset_removal" ] ||
    fail "reset path section incomplete"
  echo "paths from reset synchronizers or reset ports, left out before placement: $reset_failing failing at WC," \
    "worst $reset_worst ps at WC, worst removal or hold $reset_removal ps at BC"
fi

failing=$(awk '/^failing_count/ {print $2}' "$timing")
[ -n "$failing" ] || fail "failing path count missing"
echo "failing setup endpoints at WC, reset paths left out: ${failing:-unknown}"
if [ "${failing:-0}" != 0 ]; then
  echo "by start and end module: endpoints, worst slack, endpoints through a net of fanout over 32"
  awk -F' [|] ' '/^failing / {
      split($1, slack, " "); split($3, start, " "); split($5, end, " "); split($6, fanout, " ")
      pair = start[1] " -> " end[1]
      count[pair]++
      if (!(pair in worst) || slack[2] < worst[pair]) worst[pair] = slack[2]
      if (fanout[2] > 32) wide[pair]++
    }
    END {for (pair in count) printf "%8d %10.1f %8d  %s\n", count[pair], worst[pair], wide[pair], pair}' \
    "$timing" | sort -k2,2n
  awk -F' [|] ' '/^failing / {split($1, slack, " "); split($6, fanout, " ")
      if (fanout[2] <= 32) {count++; if (count == 1 || slack[2] < worst) worst = slack[2]}}
    END {if (count) printf "failing endpoints without a net of fanout over 32: %d, worst %.1f ps\n", count, worst
         else print "failing endpoints without a net of fanout over 32: 0"}' "$timing"
fi

# CONSTRAINT CHECKS
# Unconstrained endpoints are listed in the timing report and are expected at the reset
# synchronizer inputs. Any other check_setup warning fails.
grep -qx checks_done "$timing" || fail "check_setup did not finish"
warnings=$(awk '/^== checks/ {on = 1; next} /^checks_done/ {on = 0} on && /^Warning/' "$timing")
unconstrained=$(echo "$warnings" | sed -n -e 's/^Warning: There are \([0-9]*\) unconstrained endpoints\./\1/p' \
  -e 's/^Warning: There is \(1\) unconstrained endpoint\./\1/p')
echo "unconstrained endpoints: ${unconstrained:-0}"
other=$(echo "$warnings" | grep -v -e 'unconstrained endpoints\.$' -e 'unconstrained endpoint\.$' || true)
[ -z "$other" ] || fail "check_setup: $other"

exit $status
