#!/usr/bin/env bash
set -euo pipefail

[ $# -eq 1 ] || { echo "usage: syn/report_place.sh PLACE_DIR" >&2; exit 2; }
dir=$1
timing=$dir/timing.rpt
status=0

fail() {
  echo "FAIL: $*"
  status=1
}

for file in "$timing" "$dir/run_time.txt" "$dir/synth_stat.txt"; do
  [ -s "$file" ] || fail "missing or empty $file"
done
[ $status -eq 0 ] || exit 1
for section in design clocks setup "register to register" hold "recovery and removal" \
  "failing hold endpoints" "failing setup paths" "critical paths" end; do
  grep -qx "== $section" "$timing" || fail "timing report has no section '$section'"
done

# RUN
design=$(awk '/^design / {print $2}' "$timing")
stage=$(awk '/^stage / {print $2}' "$timing")
case $stage in
  place)
    echo "design: $design ($(awk '/^place_seconds/ {print $2}' "$dir/run_time.txt") s to placement)"
    echo "make target: place"
    echo "run: synthesis, floorplan, global placement, repair_design, detailed placement, repair_timing"
    echo "timing: placement parasitics, ideal clocks, WC and BC"
    echo "not run: clock tree, routing"
    ;;
  route)
    echo "design: $design ($(awk '/^pnr_seconds/ {print $2}' "$dir/run_time.txt") s to the routed design)"
    echo "make target: pnr"
    echo "run: synthesis, floorplan, placement, repair, clock tree, global and detailed routing, fill"
    echo "timing: OpenRCX parasitics, propagated clocks, WC and BC"
    echo "not run: DRC and LVS sign-off"
    commit=$(awk '/^commit / {print $2}' "$dir/run_time.txt")
    violations=$(awk '/^route_violations / {print $2}' "$dir/run_time.txt")
    [ -n "$commit" ] || fail "no commit in $dir/run_time.txt"
    [ -n "$violations" ] || fail "no routing violation count in $dir/run_time.txt"
    echo "commit: $commit"
    echo "detailed routing violations: $violations"
    ;;
  *) fail "no stage line in $timing" ;;
esac

# SIZE
cells=$(awk '/^ *[0-9]+ +[0-9.eE+-]+ +cells$/ {print $1; exit}' "$dir/synth_stat.txt")
area=$(awk '/^ *Chip area for (top )?module/ {print $NF; exit}' "$dir/synth_stat.txt")
[ -n "$cells" ] && [ -n "$area" ] || fail "no cell count or area in $dir/synth_stat.txt"
echo "synthesized cells: $cells, area $area um^2"
echo "placed instances: $(awk '/^instances / {print $2}' "$timing")"
grep '^Design area' "$timing" || fail "no design area after placement"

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
        *:none) echo "worst $kind slack $group $corner: no path" ;;
        *:) fail "no $kind slack for $group at $corner" ;;
        *) echo "worst $kind slack $group $corner: $slack ps" ;;
      esac
    done
  done
done

for clock in $clocks; do
  for corner in WC BC; do
    slack=$(awk -v clock=$clock -v corner=$corner '$1 == "internal" && $2 == clock && $3 == corner {print $4}' "$timing")
    case $slack in
      none) echo "worst setup slack between registers $clock $corner: no path" ;;
      "") fail "no register to register slack for $clock at $corner" ;;
      *) echo "worst setup slack between registers $clock $corner: $slack ps" ;;
    esac
  done
done

# RECOVERY AND REMOVAL
for clock in $clocks; do
  pins=$(awk -v clock=$clock '$1 == "async_pins" && $2 == clock {print $3}' "$timing")
  [ -n "$pins" ] || fail "no asynchronous pin count for $clock"
  for kind in recovery removal; do
    for corner in WC BC; do
      slack=$(awk -v kind=$kind -v clock=$clock -v corner=$corner \
        '$1 == kind && $2 == clock && $3 == corner {print $4}' "$timing")
      case $slack in
        "") fail "no $kind slack for $clock at $corner" ;;
        none) echo "worst $kind slack $clock $corner: no asynchronous pin (${pins:-0} pins)" ;;
        *) echo "worst $kind slack $clock $corner: $slack ps (${pins} asynchronous pins)" ;;
      esac
    done
  done
done
for corner in WC BC; do
  for delay in max min; do
    count=$(awk -v corner=$corner -v delay=$delay \
      '$1 == "async_failing" && $2 == corner && $3 == delay {print $4}' "$timing")
    [ -n "$count" ] || fail "no failing recovery or removal count at $corner"
    kind=$([ $delay = max ] && echo recovery || echo removal)
    echo "failing $kind endpoints at $corner: ${count:-unknown}"
  done
done

failing=$(awk '/^failing_count/ {print $2}' "$timing")
[ -n "$failing" ] || fail "failing path count missing"
echo "failing setup endpoints at WC: ${failing:-unknown}"
grep '^failing -' "$timing" | head -10 || true

# HOLD
for corner in WC BC; do
  count=$(awk -v corner=$corner '$1 == "hold_failing" && $2 == corner {print $3}' "$timing")
  macro=$(awk -v corner=$corner '$1 == "hold_macro" && $2 == corner {print $3}' "$timing")
  [ -n "$count" ] || fail "no failing hold count at $corner"
  [ -n "$macro" ] || fail "no macro input hold slack at $corner"
  echo "failing hold endpoints at $corner: $count"
  case $macro in
    none) echo "worst hold slack at macro inputs $corner: no macro" ;;
    *) echo "worst hold slack at macro inputs $corner: $macro ps" ;;
  esac
done

exit $status
