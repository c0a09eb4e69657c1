# Static timing report of one layout-flow result at both corners, for dv/mk/syn.mk.
# Runs in openroad through the flow's "run" target, so the flow's environment (libraries of
# both corners, RC settings, results folder) is set. Environment:
#   VTM_TIMING_ODB     database in the results folder (1_synth.odb, 2_floorplan.odb, 6_final.odb)
#   VTM_TIMING_SDC     its constraints (1_synth.sdc, 2_floorplan.sdc, 6_final.sdc)
#   VTM_TIMING_STAGE   "unplaced": ideal clocks, data pins only (reset nets are not buffered
#                      before placement, so recovery/removal checks are left out);
#                      "placed": after the clock tree (4_cts.odb), propagated clocks,
#                      recovery/removal checked, parasitics estimated from the placement (no
#                      wires yet: an estimate, not a layout result);
#                      "routed": propagated clocks, recovery/removal checked, parasitics from
#                      the flow's extraction (6_final.spef), and a count of unrouted nets
#   VTM_TIMING_REPORT  output file; each result line starts with "vtm_timing:"
# The last line, "vtm_timing: complete", is written only when every section was written: the
# make target refuses a report without it.
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(VTM_TIMING_ODB) $::env(VTM_TIMING_SDC)

set stage $::env(VTM_TIMING_STAGE)
set rpt [open $::env(VTM_TIMING_REPORT) w]
proc out { line } {
  upvar rpt rpt
  puts $rpt "vtm_timing: $line"
  puts "vtm_timing: $line"
}

if { $stage == "unplaced" } {
  sta::set_recovery_removal_checks_enabled 0
} elseif { $stage == "routed" } {
  sta::set_recovery_removal_checks_enabled 1
  set_propagated_clock [all_clocks]
  set spef $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef] } {
    error "vtm_timing: routed stage needs $spef"
  }
  read_spef $spef
} elseif { $stage == "placed" } {
  sta::set_recovery_removal_checks_enabled 1
  set_propagated_clock [all_clocks]
  estimate_parasitics -placement
} else {
  error "vtm_timing: unknown VTM_TIMING_STAGE $stage"
}

out "design $::env(DESIGN_NAME) stage $stage database $::env(VTM_TIMING_ODB)"
# The clocks of the constraints (syn/check_timing.sh requires the crossing section when both
# the core and the APB clock are defined).
set clk_names {}
foreach clk [all_clocks] {
  lappend clk_names [get_name $clk]
}
if { [llength $clk_names] == 0 } {
  error "vtm_timing: no clock in $::env(VTM_TIMING_SDC)"
}
out "clocks [lsort $clk_names]"

# Cells of each separately synthesized unit (make synth): VTM_TIMING_UNITS names a file of
# "UNIT INSTANCE" lines (syn/macro_units.py); the cells and macros under each instance are
# counted by the instance's hierarchical name, in the same pass and by the same rule as the
# total below. An instance with no cell stops the report.
set unit_insts {}
if { [info exists ::env(VTM_TIMING_UNITS)] && $::env(VTM_TIMING_UNITS) != "" } {
  set uf [open $::env(VTM_TIMING_UNITS) r]
  while { [gets $uf line] >= 0 } {
    if { [llength $line] == 2 } {
      # The database escapes the brackets of a flattened instance name: gen_lane\[0\].u_lane.
      set name [string map {"[" "\\[" "]" "\\]"} [lindex $line 1]]
      lappend unit_insts [list [lindex $line 0] "$name/" 0 0 [lindex $line 1]]
    }
  }
  close $uf
}

# Cell count: standard cells and macros, without physical-only cells (taps, fill, decap).
set n_std 0
set n_macro 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "BLOCK" } {
    incr n_macro
    set field 3
  } elseif { ![$master isFiller] && ![$master isEndCap]
    && ![string match "CORE_WELLTAP" [$master getType]]
    && ![string match "CORE_ANTENNACELL" [$master getType]]
    && ![string match "TAPCELL*" [$master getName]]
    && ![string match "DECAP*" [$master getName]]
    && ![string match "FILLER*" [$master getName]] } {
    incr n_std
    set field 2
  } else {
    continue
  }
  set iname [$inst getName]
  set k 0
  foreach u $unit_insts {
    if { [string first [lindex $u 1] $iname] >= 0 } {
      lset unit_insts $k $field [expr { [lindex $u $field] + 1 }]
      break
    }
    incr k
  }
}
out "cells $n_std macros $n_macro"
foreach u $unit_insts {
  if { [lindex $u 2] == 0 } {
    error "vtm_timing: no cell under unit instance [lindex $u 4]"
  }
  out "unit [lindex $u 0] [lindex $u 4] cells [lindex $u 2] macros [lindex $u 3]"
}

# Worst path of one check at one corner: slack (ps), start, end, and logic depth (cells on the
# path between the launching register or input port and the capturing pin).
# Extra arguments (such as -from and -to) narrow the paths searched.
proc worst_path { kind corner args } {
  set min_max [expr { $kind == "setup" ? "max" : "min" }]
  set pes [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1 \
    -sort_by_slack {*}$args]
  if { [llength $pes] == 0 } {
    return "none"
  }
  set pe [lindex $pes 0]
  set start [get_full_name [get_property $pe startpoint]]
  set end [get_full_name [get_property $pe endpoint]]
  set depth 0
  set first_inst ""
  foreach point [get_property $pe points] {
    set pin [get_property $point pin]
    if { [$pin is_top_level_port] } {
      continue
    }
    set inst [get_full_name [$pin instance]]
    if { $first_inst == "" } {
      set first_inst $inst
    }
    if { [get_property $pin direction] == "output" && $inst != $first_inst } {
      incr depth
    }
  }
  # A path from an input port starts at its first cell, which is logic.
  set start_pin [get_property $pe startpoint]
  if { [$start_pin is_top_level_port] && $first_inst != "" } {
    incr depth
  }
  return [format "%.1f start %s end %s depth %d" [get_property $pe slack] $start $end $depth]
}

# Endpoints with a negative setup (kind "setup") or hold ("hold") slack at a corner and the sum
# of their slacks (at most 100,000 endpoints are counted).
proc vtm_violations { kind corner } {
  set min_max [expr { $kind == "setup" ? "max" : "min" }]
  set pes [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0]
  set tns 0.0
  foreach pe $pes {
    set tns [expr { $tns + [get_property $pe slack] }]
  }
  return [format "%d tns %.1f" [llength $pes] $tns]
}

foreach corner $::env(CORNERS) {
  out "corner $corner setup [worst_path setup $corner]"
  out "corner $corner hold [worst_path hold $corner]"
  out "violations $corner setup [vtm_violations setup $corner]"
  # Hold is checked after the clock tree only (the placed and routed stages).
  if { $stage != "unplaced" } {
    out "violations $corner hold [vtm_violations hold $corner]"
  }
}
# Clock gates: the platform's integrated clock gate cells (ICG*, mapped from vtm_clk_gate by the
# flow's OPENROAD_CLKGATE) and, when there are any, the worst clock-gating check of their enable
# pins (ENA against the rising edge of CLK: setup, and hold) at each corner.
set icg_cells [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"]
set n_icg [llength $icg_cells]
set icg_ena {}
foreach pin [get_pins -quiet -of_objects $icg_cells] {
  if { [string match "*/ENA" [get_full_name $pin]] } {
    lappend icg_ena $pin
  }
}
out "clock_gates $n_icg enable_pins [llength $icg_ena]"
if { $n_icg > 0 } {
  if { [llength $icg_ena] != $n_icg } {
    error "vtm_timing: $n_icg clock gate cells but [llength $icg_ena] enable pins found"
  }
  foreach corner $::env(CORNERS) {
    out "clock_gating $corner setup [worst_path setup $corner -to $icg_ena]"
    out "clock_gating $corner hold [worst_path hold $corner -to $icg_ena]"
  }
  puts "vtm_timing: report_checks of the clock gates' enables, worst setup path at WC"
  report_checks -path_delay max -corner WC -to $icg_ena
  puts "vtm_timing: report_checks of the clock gates' enables, worst hold path at BC"
  report_checks -path_delay min -corner BC -to $icg_ena
}

# For the designers: the worst register-to-register setup path at the slow corner, which the
# port budgets do not affect (informative; the checks above cover it).
set regs [all_registers]
if { [llength $regs] > 0 } {
  out "internal WC setup [worst_path setup WC -from $regs -to $regs]"
}

# Clock domain crossing (the top level, which has both clocks; see syn/vtm.sdc): every path
# between the clocks must be one of the bounded crossing paths (set_max_delay); a path timed at
# the clocks' edge relationship or left unconstrained is not bounded, and none may have a hold
# check. For each direction: the crossing endpoints (every endpoint of the receiving clock that
# a path from the sending clock reaches, found by the worst such path of each); at each of them
# every path from the sending clock (the worst path alone could be a bounded one in front of one
# that is not), counted once per startpoint; the number of these paths, how many are not
# bounded (must be 0, each written out with its worst slack), and of endpoints; the worst
# setup path of the crossing at each corner (against the bound, or the edge relationship for a
# path that is not bounded) and the number of hold-checked crossing paths (must be 0); the log
# gets report_checks of the worst path and of every crossing endpoint. An endpoint with
# cdc_path_cap paths or more from the other clock stops the report (they would not all be seen).
set cdc_path_cap 1000
if { [llength [get_clocks -quiet core_clk]] == 1 && [llength [get_clocks -quiet apb_clk]] == 1 } {
  foreach { from to } { apb_clk core_clk core_clk apb_clk } {
    set clk_args [list -from [get_clocks $from] -to [get_clocks $to]]
    set ends [find_timing_paths -path_delay max -corner WC -group_path_count 100000 \
      -endpoint_path_count 1 -unconstrained {*}$clk_args]
    if { [llength $ends] == 0 } {
      error "vtm_timing: no path from $from to $to: the crossing is not timed"
    }
    # The endpoint pins, each once (an endpoint with a bounded and an unbounded path has a path
    # in each of two path groups). A path list is freed by the next search, so the pins are
    # taken from it first.
    set end_pins {}
    set seen [dict create]
    foreach end_pe $ends {
      set end_pin [get_property $end_pe endpoint]
      set end_name [get_full_name $end_pin]
      if { ![dict exists $seen $end_name] } {
        dict set seen $end_name 1
        lappend end_pins $end_pin
      }
    }
    # Paths counted by startpoint: one per startpoint, endpoint and kind (bounded or not),
    # whatever the routes and edges between them.
    set n_paths 0
    set unbounded 0
    foreach end_pin $end_pins {
      set end_name [get_full_name $end_pin]
      set pes [find_timing_paths -path_delay max -corner WC -from [get_clocks $from] \
        -to $end_pin -group_path_count $cdc_path_cap -endpoint_path_count $cdc_path_cap \
        -unique_paths_to_endpoint -unconstrained]
      if { [llength $pes] == 0 || [llength $pes] >= $cdc_path_cap } {
        error "vtm_timing: [llength $pes] paths from $from to $end_name"
      }
      set starts [dict create]
      foreach pe $pes {
        set start [get_full_name [get_property $pe startpoint]]
        set bounded [$pe is_path_delay]
        set slack [get_property $pe slack]
        set key [list $start $bounded]
        if { [dict exists $starts $key] } {
          set prev [dict get $starts $key]
          if { ![string is double -strict $slack]
            || ([string is double -strict $prev] && $prev <= $slack) } {
            continue
          }
        }
        dict set starts $key $slack
      }
      dict for { key slack } $starts {
        incr n_paths
        if { ![lindex $key 1] } {
          incr unbounded
          if { [string is double -strict $slack] } {
            set slack [format "%.1f" $slack]
          } else {
            set slack "unconstrained"
          }
          out [format "cdc %s %s unbounded_path start %s end %s slack %s" $from $to \
            [lindex $key 0] $end_name $slack]
        }
      }
    }
    out "cdc $from $to paths $n_paths unbounded $unbounded endpoints [llength $end_pins]"
    foreach corner $::env(CORNERS) {
      out "cdc $from $to corner $corner setup [worst_path setup $corner {*}$clk_args]"
    }
    set holds [find_timing_paths -path_delay min -corner WC -group_path_count 100000 \
      -endpoint_path_count 1 {*}$clk_args]
    out "cdc $from $to hold_paths [llength $holds]"
    puts "vtm_timing: report_checks of the crossing from $from to $to, worst path at WC"
    report_checks -path_delay max -corner WC {*}$clk_args
    puts "vtm_timing: report_checks of the crossing from $from to $to, every endpoint at WC"
    report_checks -path_delay max -corner WC -group_path_count 100000 -endpoint_path_count 1 \
      -unconstrained -format end {*}$clk_args
  }
}

if { $stage == "routed" } {
  # Signal nets with more than one connected terminal and no wire.
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
      continue
    }
    set terms [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $terms > 1 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  out "unrouted_nets $unrouted"
}

out "complete"
close $rpt
