#!/usr/bin/env bash
# The crossing check's self-test (make synth-cdc-selftest, dv/mk/syn.mk): the test design
# vtm_cdc_st_top (syn/selftest) as it is must pass syn/check_timing.sh, and each copy with one
# planted unsynchronised path must fail it on an unbounded crossing path.
# usage: cdc_selftest.sh plant CASE DIR   writes DIR/copies.txt: the copies of source files that
#                                          replace the originals in the case's synthesis (none for
#                                          "design"); a plant that changes nothing stops here
#        cdc_selftest.sh nonexc SDC OUT   writes OUT, a copy of the constraints SDC without
#                                          test_mode_i's exception
#        cdc_selftest.sh verdict WORK     checks every case's result in WORK; exits 1 on a miss
# Cases (each a copy with one change; the design's own files stay as they are):
#   design        the design as it is, timed before placement: must pass
#   core_to_apb   a core-clock flop (core_rsp_due_q) read into the APB-clock register
#                 apb_rdata_q of vtm_apb_cdc: must fail, unbounded from core_clk to apb_clk
#   apb_to_core   an APB-clock register (apb_slverr_q) read into the core-clock flop
#                 core_rsp_due_q: must fail, unbounded from apb_clk to core_clk
#   into_capture  the sending side's acknowledge synchroniser output read into the payload
#                 capture register of vtm_cdc_handshake (whose bounded path ends there too):
#                 must fail, unbounded in both directions
#   placed        the design after its clock tree, timed with recovery and removal checks (the
#                 stage where test_mode_i's path to the APB flops' reset pins is timed): must pass
#   placed_noexc  the same with the constraints less test_mode_i's exception: must fail,
#                 unbounded from test_mode_i (core_clk) to apb_clk
set -uo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
name=synth-cdc-selftest

# $1: case, $2: folder, $3: source file (repository path), $4: sed script.
plant_copy() {
  local src="$root/$3" dst="$2/src/$(basename "$3")"
  mkdir -p "$2/src"
  sed -E "$4" "$src" > "$dst"
  if cmp -s "$src" "$dst"; then
    echo "$name: $1: the plant changed nothing in $3"
    exit 1
  fi
  echo "$dst" >> "$2/copies.txt"
  echo "$name: $1: planted in a copy of $3:"
  diff "$src" "$dst" | sed "s/^/$name: $1:   /" || true
}

case "$1" in
  plant)
    c="$2"
    mkdir -p "$3"
    d="$(cd "$3" && pwd)"
    : > "$d/copies.txt"
    case "$c" in
      design) ;;
      core_to_apb)
        plant_copy "$c" "$d" rtl/cdc/vtm_apb_cdc.sv \
          's/^( +apb_rdata_q +<= )apb_rsp\.rdata;/\1apb_rsp.rdata ^ {APB_DW{core_rsp_due_q}};/' ;;
      apb_to_core)
        plant_copy "$c" "$d" rtl/cdc/vtm_apb_cdc.sv \
          's/^( +core_rsp_due_q <= )core_req_valid;/\1core_req_valid \& ~apb_slverr_q;/' ;;
      into_capture)
        plant_copy "$c" "$d" rtl/common/vtm_cdc_handshake.sv \
          's/^( +dst_data_q <= )src_data_q;/\1src_data_q ^ {WIDTH{src_ack_sync}};/' ;;
      *)
        echo "$name: unknown case $c"
        exit 1 ;;
    esac
    ;;
  nonexc)
    sed -E '/^set_false_path -from \[get_ports test_mode_i\]/d' "$2" > "$3"
    if cmp -s "$2" "$3"; then
      echo "$name: no test_mode_i exception in $2 to take out"
      exit 1
    fi
    echo "$name: placed_noexc: the constraints less the line" \
      "'$(diff "$2" "$3" | sed -n 's/^< //p')'"
    ;;
  verdict)
    w="$2"
    bad=0
    # $1: case, $2: its folder and report stem, $3: pass or fail, $4: the directions that must
    # have an unbounded path (from_clock:to_clock ...), $5: the startpoint one of them must have.
    judge() {
      local rpt="$w/$2.rpt" out="$w/$2.check" rc last n
      [ -s "$out" ] && [ -s "$out.rc" ] || { echo "$name: $1: no check result"; bad=1; return; }
      rc=$(cat "$out.rc")
      last=$(tail -n 1 "$out")
      if [ "$3" = pass ]; then
        if [ "$rc" = 0 ] && [[ "$last" == *": PASSED" ]]; then
          echo "$name: $1: passes as it must ($(grep -E 'crossing .*endpoints' "$out" |
            sed 's/^[^:]*: //' | paste -sd ';' -))"
        else
          echo "$name: $1: does NOT pass (exit $rc, '$last'; see $out)"
          bad=1
        fi
        return
      fi
      if [ "$rc" != 1 ] || [[ "$last" != *": FAILED" ]]; then
        echo "$name: $1: NOT caught (exit $rc, '$last'; see $out)"
        bad=1
        return
      fi
      local f t
      for dir in $4; do
        f=${dir%:*}
        t=${dir#*:}
        n=$(awk -v f="$f" -v t="$t" '$2 == "cdc" && $3 == f && $4 == t && $5 == "paths" \
          { print $8 }' "$rpt")
        if ! [[ "$n" =~ ^[0-9]+$ ]] || [ "$n" -eq 0 ]; then
          echo "$name: $1: fails, but not on an unbounded path from $f to $t ('$n'; see $out)"
          bad=1
          return
        fi
        if [ -n "${5:-}" ] && ! awk -v f="$f" -v t="$t" -v s="$5" '$2 == "cdc" && $3 == f &&
          $4 == t && $5 == "unbounded_path" && $7 == s { found = 1 } END { exit !found }' \
          "$rpt"; then
          echo "$name: $1: no unbounded path from $5 in $rpt"
          bad=1
          return
        fi
        echo "$name: $1: fails as it must: $n unbounded path(s) from $f to $t, e.g." \
          "$(awk -v f="$f" -v t="$t" '$2 == "cdc" && $3 == f && $4 == t &&
            $5 == "unbounded_path" { print $7, "to", $9, "slack", $11; exit }' "$rpt")"
      done
    }
    judge design design/timing pass
    judge core_to_apb core_to_apb/timing fail "core_clk:apb_clk"
    judge apb_to_core apb_to_core/timing fail "apb_clk:core_clk"
    judge into_capture into_capture/timing fail "apb_clk:core_clk core_clk:apb_clk"
    judge placed design/timing_placed pass
    judge placed_noexc design/timing_placed_noexc fail "core_clk:apb_clk" test_mode_i
    [ "$bad" -eq 0 ] || { echo "$name: FAILED"; exit 1; }
    echo "$name: PASSED"
    ;;
  *)
    echo "usage: cdc_selftest.sh plant CASE DIR | nonexc SDC OUT | verdict WORK"
    exit 1 ;;
esac
