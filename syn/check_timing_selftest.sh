#!/usr/bin/env bash
# Shows that syn/check_timing.sh fails in signoff mode on broken copies of a real routed run's
# report and metrics (make pnr-unit-selftest UNIT=<module>, after make pnr-unit).
# usage: check_timing_selftest.sh REPORT ROUTE_METRICS_JSON WORKDIR
# A passing baseline is made from copies of the report, 5_2_route.json and 6_report.json (from
# beside ROUTE_METRICS_JSON) by setting every negative slack to +1.0 ps, the failing-endpoint
# counts, unrouted nets and router violations to 0 (so that each break below is the only fault
# of its copy, whatever the run's own result); the baseline must pass. WORKDIR gets one folder
# per break, each a copy of the baseline with one change, which must make check_timing.sh exit 1
# with FAILED as its last line. The original's own result is printed. Exits 1 when the
# baseline fails or a break is not caught.
set -uo pipefail
rpt="$1"
metrics="$2"
work="$3"
final="$(dirname "$metrics")/6_report.json"
here="$(cd "$(dirname "$0")" && pwd)"
for f in "$rpt" "$metrics" "$final"; do
  [ -s "$f" ] || { echo "check_timing_selftest: $f missing"; echo "check_timing_selftest: FAILED"
    exit 1; }
done
rm -rf "$work" && mkdir -p "$work/baseline"
bad=0
base="$work/baseline"
sed -E -e 's/^(vtm_timing: corner (WC|BC) (setup|hold) )-[0-9.]+/\11.0/' \
  -e 's/^(vtm_timing: violations (WC|BC) (setup|hold) )[0-9]+ tns [-0-9.]+/\10 tns 0.0/' \
  -e 's/^(vtm_timing: unrouted_nets )[0-9]+/\10/' "$rpt" > "$base/timing.rpt"
sed -E 's/("detailedroute__route__drc_errors": *)[0-9]+/\10/' "$metrics" > "$base/5_2_route.json"
cp "$final" "$base/6_report.json"

"$here/check_timing.sh" "selftest original" "$rpt" signoff "$metrics" > "$work/original.txt" 2>&1
echo "check_timing_selftest: the run's own report: exit $?, $(tail -n 1 "$work/original.txt")"
"$here/check_timing.sh" "selftest baseline" "$base/timing.rpt" signoff "$base/5_2_route.json" \
  > "$base/out.txt" 2>&1
rc=$?
if [ "$rc" -ne 0 ] || [ "$(tail -n 1 "$base/out.txt")" != "selftest baseline: PASSED" ]; then
  echo "check_timing_selftest: the baseline does not pass (see $base/out.txt)"
  bad=1
fi

# $1: name, $2: file to change (rpt, route or final), $3: sed script.
run_case() {
  local d="$work/$1" f
  mkdir -p "$d"
  cp "$base/timing.rpt" "$base/5_2_route.json" "$base/6_report.json" "$d/"
  case "$2" in
    rpt) f=timing.rpt ;;
    route) f=5_2_route.json ;;
    final) f=6_report.json ;;
  esac
  sed -E -i "$3" "$d/$f"
  if cmp -s "$d/$f" "$base/$f"; then
    echo "check_timing_selftest: $1: the break changed nothing"
    bad=1
    return
  fi
  "$here/check_timing.sh" "selftest $1" "$d/timing.rpt" signoff "$d/5_2_route.json" \
    > "$d/out.txt" 2>&1
  echo $? > "$d/rc.txt"
}

# Breaks: each is a check that must fail.
cdc_line='vtm_timing: cdc apb_clk core_clk paths 1 unbounded 0 endpoints 1'
util_key='"finish__design__instance__utilization"'
cases=(
  "incomplete|rpt|/^vtm_timing: complete$/d"
  "no_clock_line|rpt|/^vtm_timing: clocks /d"
  "no_bc_hold|rpt|/^vtm_timing: corner BC hold /d"
  "negative_bc_hold|rpt|s/^(vtm_timing: corner BC hold )[-0-9.]+/\1-3.5/"
  "negative_wc_setup|rpt|s/^(vtm_timing: corner WC setup )[-0-9.]+/\1-12.0/"
  "unparsed_wc_setup|rpt|s/^(vtm_timing: corner WC setup )[-0-9.]+/\1none/"
  "no_wc_hold_count|rpt|/^vtm_timing: violations WC hold /d"
  "unparsed_bc_setup_count|rpt|s/^(vtm_timing: violations BC setup )[0-9]+/\1x/"
  "no_unrouted_count|rpt|/^vtm_timing: unrouted_nets /d"
  "unrouted_net|rpt|s/^(vtm_timing: unrouted_nets )[0-9]+/\17/"
  "no_cell_count|rpt|/^vtm_timing: cells /d"
  "crossing_without_clocks|rpt|s/^vtm_timing: complete$/$cdc_line\nvtm_timing: complete/"
  "drc_violations|route|s/(\"detailedroute__route__drc_errors\": *)[0-9]+/\13/"
  "no_drc_count|route|/detailedroute__route__drc_errors/d"
  "no_core_area|final|/finish__design__core__area/d"
  "unparsed_utilisation|final|s/($util_key: *)[0-9.e+-]+/\1\"n\/a\"/"
)
for c in "${cases[@]}"; do
  IFS='|' read -r name file script <<<"$c"
  run_case "$name" "$file" "$script"
  d="$work/$name"
  [ -f "$d/rc.txt" ] || continue
  last=$(tail -n 1 "$d/out.txt")
  if [ "$(cat "$d/rc.txt")" = 1 ] && [ "$last" = "selftest $name: FAILED" ]; then
    why=$(grep -m 1 -E ': (negative|unrouted nets [1-9]|detailed-route violations [1-9])' \
      "$d/out.txt" || tail -n 2 "$d/out.txt" | head -n 1)
    echo "check_timing_selftest: $name: fails as it must ($why)"
  else
    echo "check_timing_selftest: $name: NOT caught (exit $(cat "$d/rc.txt"), '$last')"
    bad=1
  fi
done
[ "$bad" -eq 0 ] || { echo "check_timing_selftest: FAILED"; exit 1; }
echo "check_timing_selftest: PASSED"
