#!/usr/bin/env bash
# Checks a syn/vtm_timing.tcl report and prints its summary line.
# usage: check_timing.sh TARGET REPORT MODE [ROUTE_METRICS_JSON]
#   MODE setup:  worst setup slack >= 0 at every corner (synthesis and floorplan results)
#   MODE placed: setup and hold slack >= 0 at every corner (after the clock tree, parasitics
#                estimated from the placement)
#   MODE signoff: setup and hold slack >= 0 at every corner, no unrouted net, and no violation
#                 left by the detailed router (ROUTE_METRICS_JSON, the flow's 5_2_route.json);
#                 prints the core area and utilisation from the flow's final report
#                 (6_report.json beside it)
# Fails (exit 1) when the report or a section of it is missing, a number does not parse, or a
# limit is missed; the last line says PASSED or FAILED.
set -uo pipefail
target="$1"
rpt="$2"
mode="$3"
metrics="${4:-}"
fail() { echo "$target: $*"; echo "$target: FAILED"; exit 1; }
[ -s "$rpt" ] || fail "timing report $rpt missing or empty"
grep -qx 'vtm_timing: complete' "$rpt" || fail "timing report $rpt is incomplete"
num='^-?[0-9]+(\.[0-9]+)?$'

cells=$(awk '$2 == "cells" { print $3 }' "$rpt")
macros=$(awk '$2 == "cells" { print $5 }' "$rpt")
[[ "$cells" =~ ^[0-9]+$ && "$macros" =~ ^[0-9]+$ ]] || fail "no cell count in $rpt"
echo "$target: cells $cells, RAM macros $macros"

bad=0
corners=$(awk '$2 == "corner" { print $3 }' "$rpt" | sort -u)
[ -n "$corners" ] || fail "no corner in $rpt"
for c in WC BC; do
  grep -qw "$c" <<<"$corners" || fail "corner $c missing from $rpt"
done
for c in WC BC; do
  for check in setup hold; do
    line=$(awk -v c="$c" -v k="$check" '$2 == "corner" && $3 == c && $4 == k' "$rpt")
    [ -n "$line" ] || fail "no $check line for corner $c"
    slack=$(awk '{ print $5 }' <<<"$line")
    [[ "$slack" =~ $num ]] ||
      fail "corner $c $check: no constrained path or unparsed slack '$slack'"
    path=$(awk '{ print "from", $7, "to", $9, "logic depth", $11 }' <<<"$line")
    echo "$target: corner $c worst $check slack $slack ps, $path"
    if [ "$check" = setup ] || [ "$mode" != setup ]; then
      if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
        echo "$target: negative $check slack at $c"
        bad=1
      fi
    fi
  done
done

# Failing endpoints and their total negative slack per corner (information; the slack checks
# above decide): setup in every mode, hold too in the placed and signoff modes (the report has
# hold counts only after the clock tree).
kinds=setup
[ "$mode" != setup ] && kinds="setup hold"
for c in WC BC; do
  for check in $kinds; do
    line=$(awk -v c="$c" -v k="$check" '$2 == "violations" && $3 == c && $4 == k' "$rpt")
    n=$(awk '{ print $5 }' <<<"$line")
    tns=$(awk '{ print $7 }' <<<"$line")
    [[ "$n" =~ ^[0-9]+$ && "$tns" =~ $num ]] ||
      fail "no or unparsed $check violation count for corner $c in $rpt"
    echo "$target: corner $c $check endpoints failing $n, total negative slack $tns ps"
  done
done

internal=$(awk '$2 == "internal" && $3 == "WC" && $4 == "setup"' "$rpt")
if [ -n "$internal" ]; then
  awk -v t="$target" '{ print t ": corner WC worst register-to-register setup slack", $5,
    "ps, from", $7, "to", $9, "logic depth", $11 }' <<<"$internal"
fi

# Clock gates (the platform's integrated clock gate cells): their count, and where there are
# any, the worst clock-gating check of their enables at each corner: setup must be met in every
# mode, hold from the clock tree on (placed and signoff modes), as for the other checks.
line=$(awk '$2 == "clock_gates"' "$rpt")
n_icg=$(awk '{ print $3 }' <<<"$line")
[[ "$n_icg" =~ ^[0-9]+$ ]] || fail "no or unparsed clock gate count in $rpt"
echo "$target: clock gate cells $n_icg"
if [ "$n_icg" -gt 0 ]; then
  for c in WC BC; do
    for check in setup hold; do
      line=$(awk -v c="$c" -v k="$check" '$2 == "clock_gating" && $3 == c && $4 == k' "$rpt")
      [ -n "$line" ] || fail "no clock-gating $check line for corner $c"
      slack=$(awk '{ print $5 }' <<<"$line")
      [[ "$slack" =~ $num ]] || fail "clock gating $c $check: unparsed slack '$slack'"
      awk -v t="$target" -v c="$c" -v k="$check" '{ print t ": corner " c " worst clock-gating " \
        k " slack", $5, "ps, from", $7, "to", $9 }' <<<"$line"
      if [ "$check" = setup ] || [ "$mode" != setup ]; then
        if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
          echo "$target: negative clock-gating $check slack at $c"
          bad=1
        fi
      fi
    done
  done
fi

# Clock domain crossing, where the constraints define both the core and the APB clock (the
# top level; a unit has the core clock only): every path between the clocks bounded (the report
# counts every path to each crossing endpoint), bounded paths met at every corner, no hold check
# on them.
clocks=$(awk '$2 == "clocks" { $1 = ""; $2 = ""; sub(/^ +/, ""); print }' "$rpt")
[ -n "$clocks" ] || fail "no clock line in $rpt"
echo "$target: clocks $clocks"
cdc=$(awk '$2 == "cdc"' "$rpt")
if grep -qw core_clk <<<"$clocks" && grep -qw apb_clk <<<"$clocks"; then
  [ -n "$cdc" ] || fail "both clocks defined but no crossing section in $rpt"
elif [ -n "$cdc" ]; then
  fail "crossing section in $rpt without both clocks"
fi
if [ -n "$cdc" ]; then
  for dir in "apb_clk core_clk" "core_clk apb_clk"; do
    set -- $dir
    line=$(awk -v f="$1" -v t="$2" '$2 == "cdc" && $3 == f && $4 == t && $5 == "paths"' "$rpt")
    [ -n "$line" ] || fail "no crossing count from $1 to $2"
    n=$(awk '{ print $6 }' <<<"$line")
    unb=$(awk '{ print $8 }' <<<"$line")
    ends=$(awk '$9 == "endpoints" { print $10 }' <<<"$line")
    [[ "$n" =~ ^[0-9]+$ && "$unb" =~ ^[0-9]+$ && "$ends" =~ ^[0-9]+$ ]] ||
      fail "unparsed crossing count '$line'"
    echo "$target: crossing $1 to $2: $n paths to $ends endpoints, $unb not bounded"
    # Each path that is not bounded (the report writes one line for each).
    awk -v t="$target" -v f="$1" -v to="$2" '$2 == "cdc" && $3 == f && $4 == to &&
      $5 == "unbounded_path" { print t ": not bounded: " $7 " to " $9 ", slack " $11 }' "$rpt"
    [ "$unb" -eq 0 ] || bad=1
    for c in WC BC; do
      line=$(awk -v f="$1" -v t="$2" -v c="$c" \
        '$2 == "cdc" && $3 == f && $4 == t && $5 == "corner" && $6 == c && $7 == "setup"' "$rpt")
      [ -n "$line" ] || fail "no crossing setup line from $1 to $2 at $c"
      slack=$(awk '{ print $8 }' <<<"$line")
      [[ "$slack" =~ $num ]] || fail "crossing $1 to $2 at $c: unparsed slack '$slack'"
      awk -v t="$target" -v c="$c" -v f="$1" -v to="$2" '{ print t ": crossing " f " to " to \
        ", corner " c " worst slack against the bound", $8, "ps, from", $10, "to", $12 }' <<<"$line"
      if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
        echo "$target: negative crossing slack at $c"
        bad=1
      fi
    done
    line=$(awk -v f="$1" -v t="$2" '$2 == "cdc" && $3 == f && $4 == t && $5 == "hold_paths"' \
      "$rpt")
    holds=$(awk '{ print $6 }' <<<"$line")
    [[ "$holds" =~ ^[0-9]+$ ]] || fail "no crossing hold count from $1 to $2"
    [ "$holds" -eq 0 ] || { echo "$target: $holds hold-checked crossing paths"; bad=1; }
  done
fi

if [ "$mode" = signoff ]; then
  unrouted=$(awk '$2 == "unrouted_nets" { print $3 }' "$rpt")
  [[ "$unrouted" =~ ^[0-9]+$ ]] || fail "no unrouted-net count in $rpt"
  echo "$target: unrouted nets $unrouted"
  [ "$unrouted" -eq 0 ] || bad=1
  [ -s "$metrics" ] || fail "route metrics $metrics missing"
  drc=$(grep -o '"detailedroute__route__drc_errors": *[0-9]*' "$metrics" | grep -o '[0-9]*$')
  [[ "$drc" =~ ^[0-9]+$ ]] || fail "no detailed-route violation count in $metrics"
  echo "$target: detailed-route violations $drc"
  [ "$drc" -eq 0 ] || bad=1
  # Size of the finished layout (information): the flow's final report beside the route metrics.
  final="$(dirname "$metrics")/6_report.json"
  [ -s "$final" ] || fail "final metrics $final missing"
  area=$(grep -o '"finish__design__core__area": *[0-9.e+-]*' "$final" | grep -o '[0-9.e+-]*$')
  util=$(grep -o '"finish__design__instance__utilization": *[0-9.e+-]*' "$final" |
    grep -o '[0-9.e+-]*$')
  [[ "$area" =~ $num && "$util" =~ $num ]] ||
    fail "no core area or utilisation in $final"
  awk -v t="$target" -v a="$area" -v u="$util" 'BEGIN { printf "%s: core area %.1f um^2, " \
    "utilisation %.1f%%\n", t, a, 100 * u }'
elif [ "$mode" != setup ] && [ "$mode" != placed ]; then
  fail "unknown mode $mode"
fi

[ "$bad" -eq 0 ] || { echo "$target: FAILED"; exit 1; }
echo "$target: PASSED"
