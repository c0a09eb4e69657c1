# Vantage-MIMO

A MIMO receive block for a base-station baseband chip, in synthesizable SystemVerilog. It reads
per-subcarrier channel matrices H and received vectors y from memory through an AXI4 manager,
computes the QR decomposition of each H by CORDIC Givens rotations with the y vectors rotated
alongside (z = Q^H y), runs soft-output K-Best detection on the real-valued tree, and writes
8-bit LLRs back to memory, under descriptor rings programmed over APB4. Core clock 500 MHz, APB
clock 100 MHz.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`); the bit-true
algorithms are `doc/spec/qr.rst` and `doc/spec/detect.rst`. The next release's features not built
yet, the tests that fail and the targets not met are listed in `doc/known-issues.rst`.

## Features

- Up to four layers and four receive antennas (NT <= NR <= 4), QPSK to 256-QAM, K = 1 to 16
  per job (within the configuration's K_MAX and largest constellation).
- CORDIC QR decomposition (2D, Householder 3D and 4D/2D processors with coarse rotation), one
  4x4 H with four y vectors per about 40 cycles per engine.
- Rotation replay: the direction bits of each H are stored and applied to the group's further y
  vectors (one y vector per 4 cycles per engine), so G, the subcarriers per H, is 1 to 4096.
- Soft-output K-Best detection with discarded-path selection and the relaxed fill rule; 8-bit
  LLRs with a programmable scale, clip and sign.
- Descriptor rings (64-byte descriptors) with doorbells, weighted round-robin between rings,
  two jobs in flight per ring, drain, abort, single-step, per-job error reporting, status
  write-back and level interrupts.
- Debug and observability: performance counters per unit, engine, lane and ring (busy, stalls
  by cause, vectors, discarded paths used, relaxed-rule fills; freeze, clear, preload, overflow
  interrupt), a time-stamped trace RAM (filters, stop-when-full or wrap, trace-full interrupt),
  capture of one vector's R, z, survivor list and LLRs; APB byte strobes honoured.
- One AXI4 manager (bursts up to 16 beats, 16 reads and 8 writes in flight; H and y at any
  4-byte address, LLRs at any byte) and one APB4 subordinate on its own clock.

Every feature of the first release is built; the targets it misses and the tests that fail are
listed in `doc/known-issues.rst`.

## Block diagram

```
 APB4 --vtm_apb_cdc--> vtm_regs <------ vtm_dbg (counters, trace, capture)
                          |
                     vtm_job_mgr --fetch--> vtm_rd_dma <==AXI4 AR/R==>
                      |   |   | tile order      | beats by read ID
                      |   |   |                 v
                      |   |   |       vtm_tile_buf[e] (SLOTS tile slots, per QR engine)
                      |   |   |          | H and first y's       | further y's
                      |   |   |          v                       v
                      |   |   |   vtm_qr_engine[e] --record--> vtm_rot_replay[e]
                      |   |   |          | R, z                  | z
                      |   |   |          v                       v
                      |   |   +-----> vtm_rz_dist (R per group, sequence numbers, credits)
                      |   |                     | R + z + tags
                      |   |                     v
                      |   |           vtm_lane[l] (K-Best levels, discarded paths, LLR unit)
                      |   |                     | LLRs + sequence number
                      |   |                     v
                      |   +---------> vtm_out_reorder --> vtm_wr_dma <==AXI4 AW/W/B==>
                      +<------------- completion, errors ------+
```

## Configurations

| parameter | macro-cell (`vtm_top_macro`) | test-chip (`vtm_top_testchip`) |
| --- | --- | --- |
| QR engines | 2 | 1 |
| detection lanes | 4 | 1 |
| K_MAX | 16 | 4 |
| largest constellation | 256-QAM | 64-QAM |
| descriptor rings | 8 | 2 |
| AXI data width | 128 | 64 |
| output reorder entries | 128 | 16 |
| trace entries | 2048 | 64 |
| tile slots per QR engine | 12 | 14 |
| record entries per QR engine | 8 | 8 |

## Repository

- `rtl/` one folder per unit, `rtl/pkg` (shared package), `rtl/common` (flop and RAM-backed
  FIFOs, arbiters, credit counters, synchronisers, RAM and clock-gate wrappers); `rtl/vtm.f`
  lists the design.
- `dv/` reference model (`dv/model`, C++ over DPI-C), bound checkers, unit and top-level tests,
  formal proofs (`dv/formal`), make fragments (`dv/mk`).
- `syn/` SDC and OpenROAD flow settings (asap7); `lint/` waivers with reasons; `sw/` register
  header and a small driver.

## Build and test

Needs Verilator 5.052, slang, Yosys with read_slang, Verible, SymbiYosys, g++, gcc and Python 3
with NumPy; the layout targets need the OpenROAD flow scripts in `FLOW_HOME`. NumPy is taken from
the Debian package `python3-numpy`, which `.ci/run` installs with apt together with make, g++,
python3 and git; the EDA tools are expected on the machine.

```
make lint    # Verilator -Wall and slang on every lint top, Verible format check
make elab    # Yosys read_slang: no latch, combinational loop, undriven or multiply driven net
make test    # every self-checking test in TESTS, fixed seeds, one summary line
make formal  # SymbiYosys: proofs of the common cells, the output reorder, the distributor's
             # credits and the ring controller, a bounded check of the write DMA; in CI
make run-<test>   # one test, e.g. make run-tb_qr_perf; doc/testplan.rst lists them
make netlist-qr   # the six QR engine tests on its Yosys netlist (large build; not in make test)
make netlist-lane # tb_lane_tc_streams on the lane's Yosys netlist (not in make test)
make synth        # macro-cell top bottom up on asap7, timing at both corners (hours; not in CI)
make pnr-unit UNIT=<module> # one test-chip unit through the whole layout flow (not in CI)
make synth-cdc-selftest # the clock-crossing check on a small test design: passes as it is,
                        # fails on each planted unsynchronised path (not in CI)
make coverage     # make test with line and branch coverage, per-unit table (not in CI)
make mutants      # 30 planted faults drawn from the fault table, killed or not (not in CI)
```

The test command is `make test`; `.ci/run` runs `make lint`, `make elab` and `make test` side
by side on a clean clone (the lint and elaboration logs are printed after the tests; each
command's wall and CPU time ends its log). The lint and elaboration tops are the units and the
two configuration wrappers (each `dv/mk/*.mk` adds its own); `make lint` and `make elab` run
their tops in parallel (`LINT_JOBS`, `ELAB_JOBS`, default `JOBS` = the number of cores).
`make elab` checks `vtm_top_macro` without flattening it (one module per instance, identical
ones merged so that the four lanes are checked once, then combinational loops through module
boundaries on port-to-port skeletons, `dv/scripts/vtm_elab.py`; `doc/testplan.rst`, "Static
checks"), the other tops flat. `make test` first builds the simulators that several tests share
(the top level in both configurations, the lane, tile-buffer, QR-engine and replay testbenches
in each parameter set, and Verilator's run-time objects of the cell tests), at most four at a
time, the macro-cell top first and with all of `JOBS`, then runs the suite, the longest tests
first (`SUITE_FIRST` in the `Makefile`). A test on the known-failures list
(`dv/known_failures.txt`, also in `doc/known-issues.rst`) is reported and does not fail the run;
any other failure does.

Simulator builds compile the per-cycle C++ and Verilator's library at `-O1` and the code that
runs once (constructors, random initial state, the settle at time 0) at `-O0` (the `VL_OPT_*`
variables). Measured on the lane testbench (macro-cell set, cores 0 and 1): 248 CPU seconds
against 370 with every file at `-O1` and compiled on its own; `-Og` for the per-cycle code saved
another 25 % of the build but ran the lane tests 27 to 30 % slower; `-O0` throughout builds
`tb_qr_random` in about 66 s but runs it in 111 s against 3.3 s. The cell testbenches use `-Os`
and share one `-O0` build of Verilator's run-time objects (about 6 CPU seconds per cell test
instead of 21).

`.ci/run` figures, with their conditions. Before these build changes (clean clone of d187015, empty
HOME, 8 cores, one other simulation running): 2,122 s (35 minutes), `make lint` about 2 minutes,
then `make test` (95 tests passed, the 2 listed known failures reported) with `make elab` beside it
(the Yosys check of `vtm_top_macro` alone 1,296 s in 2.2 GB). With them, on 2 cores (clean clone of
8d1ce28, empty HOME, `taskset -c 0,1`; the other six cores and most of the memory busy with other
builds): 3,007 s (50 minutes) in all, green, `95 passed, 2 failed` (the 2 listed known failures);
`make lint` 354 s wall, 219 CPU seconds; `make elab` 784 s, 629 CPU s (`vtm_top_macro`: 1,375
instance modules merged into 327, 783 s, 334 CPU s, 1.4 GB); `make test` 3,006 s, 4,939 CPU s
(shared simulators 2,062 s, of which the macro-cell top 1,916 s at -j 2, 1,540 CPU s, and the test
chip 898 s at -j 1, 488 CPU s; `top_dbg_trace` 658 s in the suite). On 8 cores (clean clone of
a3db43e, empty HOME; two syntheses at low priority ran beside it): 1,689 s (28 minutes), green, `99
passed, 1 failed` (the listed known failure); the macro-cell simulator built in 855 s (-j 8), then
`top_dbg_trace` ran 832 s, which is the whole run's critical path; `make elab` 351 s
(`vtm_top_macro` 1,371 instance modules merged into 329). With the unit tests of the register file,
DMAs, output reorder, distributor and job manager added (clean clone of e6c27d3, empty HOME, 8
cores; `make synth` and a lane synthesis, about 11 GB, ran beside it): 971 s (16 minutes), green,
`166 passed, 1 failed` (the listed known failure); `make lint` 151 s, `make elab` 240 s; the shared
simulators 668 s (the macro-cell top 537 s at -j 8); `top_dbg_trace` 303 s in the suite. Again on
606f050 (a lane's timing in OpenROAD, 7.8 GB, beside it): 868 s, green, `166 passed, 1 failed`;
`make lint` 107 s, `make elab` 196 s. With this release's work (clean clone of 3373239, empty HOME,
8 cores; beside it a mutation rerun, a coverage run of unit tests, a unit synthesis and a unit's
detailed routing): 1,619 s (27 minutes), `207 passed, 3 failed` (the listed `top_throughput` and
`top_bw_drain_abort`, and `top_bw_share`, listed since); `make test` 5,232 CPU s, its shared
simulators 1,307 s (the macro-cell top 1,049 s at -j 8, the test chip 578 s at -j 4); beside it
`make lint` 249 s, `make elab` 356 s, `make formal` 173 s. On 2 cores (clean clone of b3971af, empty
HOME, `taskset -c 0,1`, the other six cores busy with syntheses, a layout run and simulator builds,
load 15 to 23): 4,988 s (83 minutes), not green, `155 passed, 12 failed`: that commit had the
register map's new definitions without the register file's RTL (the ten register-file unit tests and
`top_dbg_counters` failed within seconds) and three formal wrappers not in Verible's format; `make
test` 7,587 CPU s, its shared simulators 2,692 s (the macro-cell top 2,024 s at -j 2, the test chip
1,032 s at -j 1); `make lint` 471 s, `make elab` 901 s, `make formal` 276 s. Parts measured before
on cores 0 and 1 (wall and CPU seconds): `make lint JOBS=2` 100 s, 183 CPU s; `make -j 2 elab-<top>`
for every elaboration top but `vtm_top_macro` 173 s, 272 CPU s; the 73 tests other than the
top-level ones (`run_suite.py --jobs 2`, as `make test` runs it), with their builds, 902 s and 1,614
CPU s before, 1,181 CPU s for their simulator builds plus 195 for the suite after; the top-level
test runs, each alone on one core, 1,430 CPU s (`top_dbg_trace` 527 of them). Again on 2 cores
with the suite of dc8b713 (clean clone, empty HOME, `taskset -c 0,1`; the other six cores busy
with `make synth`, unit syntheses, simulator builds and tests, load 18 to 27): 2,743 s (46 minutes),
green, `207 passed, 3 failed` (the three listed then); `make test` 2,743 s, 4,283 CPU s, its
shared simulators 2,171 s (the macro-cell top 1,282 s at -j 2, the test chip 726 s at -j 1);
beside it `make lint` 487 s, `make elab` 584 s, `make formal` 330 s. On 8 cores with this
release's tests (clean clone of cb643bc, empty HOME; `make synth`'s last steps and a unit
synthesis ran beside it): 1,072 s (18 minutes), green, `238 passed, 1 failed` (the listed
`top_throughput`); `make test` 1,072 s, 4,139 CPU s, its shared simulators 893 s (the macro-cell
top 710 s at -j 8, the test chip 358 s at -j 4); beside it `make lint` 176 s, `make elab` 216 s,
`make formal` 89 s. On 8 cores with this release's last RTL (clean clone of 0262bd9, empty
HOME, nothing else running): 1,132 s (19 minutes), green, `241 passed, 1 failed` (the listed
`top_throughput`); beside it `make lint` 184 s (with the bind check), `make elab` 195 s, `make
formal` 86 s (81e5c54, one tile-buffer simplification earlier: 1,264 s, the same counts). With
the ring start rule, the dispatcher checker's record waits and their tests (clean clone of
b58a136, empty HOME, 8 cores; a unit layout at low priority beside it): 1,272 s (21 minutes),
green, `248 passed, 1 failed` (the listed `top_throughput`); shared simulators 1,012 s (the
macro-cell top 657 s at -j 8, the test chip 369 s at -j 4); beside it `make lint` 215 s, `make
elab` 241 s, `make formal` 113 s. The build work's targets, 12 minutes on 8 cores and 45 on 2,
are not met (21 minutes on 8 cores with b58a136; 46 minutes on 2 cores with dc8b713, whose suite
had 210 tests against 249 now; the 2-core run was not repeated); the 2-core run is inside the
120-minute limit of one CI run and the aim of 60 minutes.

## Measured results

Figures come from the make target named beside them (`.ci/run` on a clean clone, fixed seeds);
`doc/performance.rst`, `doc/synthesis.rst` and `doc/known-issues.rst` give the conditions.

- Single-vector job, doorbell to interrupt (`make run-top_latency`, macro-cell): worst 598
  cycles (4x4 256-QAM K=16) against the 700-cycle target; met for every size.
- Throughput (`make run-top_throughput`, macro-cell, 4x4 64-QAM K=10, 4,096 vectors, G=12,
  40-cycle memory): **not met**: the lanes take one vector every 2.516 cycles (target 2.5;
  4,096 vectors in 10,304 cycles from the first one a lane took), every vector bit-exact; the
  lanes wait only in the job's first 330 cycles, for the first groups' replayed vectors; read
  utilisation 53.4 % and write 60.0 % at the target rate meet their targets (60 %, 75 %).
- QR engines at the top with the replay running (`make run-top_qr_interval`): every tile is
  taken within 40 cycles of its engine's previous tile, H-in to R-out latency at most 198
  cycles (target 200). Engine alone (`make run-tb_qr_perf`): latency 178 cycles for an
  isolated 4x4 tile, up to 199 on a 40-cycle grid; back to back one 4x4 tile every 40.00
  cycles.
- Rotation replay alone (`make run-tb_replay_perf`): one y vector every 4.000 cycles for every
  size, 116 cycles from input to output.
- Debug cost (`make run-top_dbg_cost_g12`, macro-cell, the throughput job): enabling the
  trace and all counters changes the cycles by -0.19 % from doorbell to interrupt and -0.13 %
  at the lane intake (limit +1 %); on a G=4 job (`make run-top_dbg_cost`) -0.08 %.
- Detection lane (`make run-tb_lane_latency`): 94 cycles at 4x4 64-QAM K=4 (limit 103), 145
  at K=10 (157), 201 at 4x4 256-QAM K=16 (211); every size keeps one vector every max(K,4)
  cycles (`make run-tb_lane_interval`, `make run-tb_lane_tc_interval`).
- Synthesis on asap7 at 2 ns before placement (`doc/synthesis.rst`): units by `make syn-unit`:
  the rotation replay 114,269 cells (budget 120,000), the tile buffer 19,525 plus 8 RAM macros
  (25,000), the distributor 35,208 plus 36 macros (40,000), each meeting 2 ns. The whole
  macro-cell top (`make synth`, bottom up, the lanes by timing models; run 7, RTL of c64ae1c,
  memory check at the platform's 4,096 bits): 4.60 million cells (budget 3 million, **not met**)
  and 106 RAM macros; per lane 910,121 (budget 500,000, **not met**), per QR engine 227,840
  (130,000, **not met**); inside each lane +167.2 ps at the slow corner; `make synth` passes.
  Its database timed again with the present `syn/vtm.sdc` (every crossing path bounded, no false
  path between the clocks but `test_mode_i`'s into the APB flops' reset pins; the timing step of
  `make synth` run by hand): no setup path fails at either corner (worst +206.5 ps at the slow
  corner), and every path between the clocks is a bounded handshake path. Hold is not checked
  before the clock tree (-2.0 ps at the fast corner into a RAM macro's write data). `make
  synth-cdc-selftest` shows the crossing check failing on planted unsynchronised paths.
  `make pnr` has not been run; units laid out by `make pnr-unit`: `vtm_job_mgr` routed and
  passes at both corners (run again on 0c26799 with the 4,096-bit memory check: 18,941 cells,
  slow-corner setup +431.3 ps, hold +82.7 and +37.4 ps, no router violation).
- Netlist simulation (`make netlist-qr`, `make netlist-lane`): the QR unit tests pass on a
  Yosys gate netlist of the engine, a lane test on a word-level netlist of the lane.
