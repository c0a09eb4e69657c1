# Vantage-MIMO

A MIMO receive block for a base-station baseband chip, in synthesizable SystemVerilog. It reads
per-subcarrier channel matrices H and received vectors y from memory through an AXI4 manager,
computes the QR decomposition of each H by CORDIC Givens rotations with the y vectors rotated
alongside (z = Q^H y), runs soft-output K-Best detection on the real-valued tree, and writes
8-bit LLRs back to memory, under descriptor rings programmed over APB4. Core clock 500 MHz, APB
clock 100 MHz.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`); the bit-true
algorithms are `doc/spec/qr.rst` and `doc/spec/detect.rst`. What is not built yet, the tests that
fail and the targets not met are listed in `doc/known-issues.rst`.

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
- Debug and observability: 80 performance counters (freeze, clear, preload, overflow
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
| output reorder entries | 64 | 16 |
| trace entries | 2048 | 64 |
| tile slots per QR engine | 12 | 14 |
| record entries per QR engine | 8 | 8 |

## Repository

- `rtl/` one folder per unit, `rtl/pkg` (shared package), `rtl/common` (FIFOs, arbiters, credit
  counters, synchronisers, RAM and clock-gate wrappers); `rtl/vtm.f` lists the design.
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
make formal  # SymbiYosys proofs of the FIFO, round-robin arbiter and credit counter
make run-<test>   # one test, e.g. make run-tb_qr_perf; doc/testplan.rst lists them
```

The test command is `make test`; `.ci/run` runs `make lint`, then `make elab` beside
`make test`, on a clean clone. The lint and elaboration tops are the units and the two
configuration wrappers (each `dv/mk/*.mk` adds its own); `make lint` and `make elab` run their
tops in parallel (`LINT_JOBS`, `ELAB_JOBS`, default `JOBS` = the number of cores).
`make elab` checks `vtm_top_macro` without flattening it (every module once, then combinational
loops through module boundaries on port-to-port skeletons, `dv/scripts/vtm_elab.py`;
`doc/testplan.rst`, "Static checks"), the other tops flat. `make test` first builds the four
simulators that several tests share (the top level in both configurations, the lane testbench in
two parameter sets) side by side, then runs the suite. A test on the known-failures list
(`dv/known_failures.txt`, also in `doc/known-issues.rst`) is reported and does not fail the run;
any other failure does.

Measured on this project's machine (8 cores, 24 GB), shared with other builds and tests running
at the same time (load average given):

- `make lint`: 92 s with the default 8 jobs (load 4 to 5); 173 s on two cores
  (`taskset -c 0,1`, load 12 to 14).
- `make elab` without `vtm_top_macro` (`make -j 8 elab-<top> ...`): 102 s with 8 jobs (load 5
  to 6; the longest tops `vtm_lane` 102 s and `vtm_top_testchip` 87 s); 139 s on two cores
  (load about 5). `vtm_top_testchip` alone on the idle machine: 60 s and 1.6 GB flat
  (`make elab-vtm_top_testchip`), 152 s and 0.36 GB with `dv/scripts/vtm_elab.py`; with the
  script, `vtm_lane` at the macro cell's parameters 213 s and 0.40 GB, `vtm_qr_engine` 25 s and
  0.15 GB (load about 5).
- C++ optimisation of the simulators (`make run-tb_qr_random` with `TB_QR_VL_EXTRA`, its build
  at two compile jobs, load 12 to 20): `-O0` built in about 66 s and ran 111 s, `-O1` about
  140 s and 3.3 s, `-O2` about 139 s and 3.0 s, `-Os` about 98 s and 4.8 s; so the suite keeps
  `-O1`. The cell testbenches build faster with `-Os` at no cost in run time
  (`dv/mk/common.mk`) and use it. Hot code at `-O1` with the once-run code at Verilator's
  default `-O0` (`-MAKEFLAGS OPT_FAST=-O1`) built in 50 to 63 s against 54 to 59 s for
  `-CFLAGS -O1` (load 4 to 6): no difference beyond the noise.
- The 18 cell tests with `-Os`: 18 passed, two at a time, 3 min 24 s (load about 5).

Not run after these changes, so no figure is given: `make elab` of `vtm_top_macro`, `make test`
as a whole (on 8 or on 2 cores), and `.ci/run`; `doc/known-issues.rst` lists what has not run.

## Measured results

Figures come from the make target named beside them; `doc/synthesis.rst` and
`doc/performance.rst` give the conditions.

- Single-vector job, doorbell to interrupt (`make run-top_latency`, macro-cell): worst 594
  cycles (4x4 256-QAM K=16) against the 700-cycle target; met for every size.
- QR engines at the top (`make run-top_qr_interval`): 40-cycle interval kept, H-in to R-out
  latency up to 196 cycles (target 200). Engine alone (`make run-tb_qr_perf`): mean interval
  39.33 cycles, latency up to 196 cycles.
- Throughput (`make run-top_throughput`): **not met**. The specified job (G = 12) is refused
  because the rotation replay is not built; with G = 4 the four lanes take one vector every
  5.81 cycles (target 2.5).
- Detection lane (`make run-tb_lane_latency`): 143 to 144 cycles at 4x4 64-QAM K=10, 199 cycles
  at 4x4 256-QAM K=16; one DP-bound size misses its latency target by one cycle, and two sizes
  miss one vector every max(K,4) cycles by one or two cycles in 31 (`doc/known-issues.rst`).
- Synthesis on asap7 at 2 ns before placement: the QR engine (`make syn-qr`, 389,903 cells,
  +275.6 ps at the slow corner) and one lane level stage (`make syn-lane-level`, +34.1 ps) meet
  setup; the lane's LLR unit (`make syn-lane-llr`) misses by 29.5 ps; the system units
  (`make syn-unit UNIT=<unit>`, `doc/synthesis.rst`) met setup before their latest changes.
  The tops (`make synth`, `make pnr`) have not been run.
