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

## Block diagram

```
 APB4 --vtm_apb_cdc--> vtm_regs
                          |
                     vtm_job_mgr --fetch--> vtm_rd_dma <==AXI4 AR/R==>
                      |   |   ^                 | beats by read ID
                      |   |   |                 v
                      |   |   |       vtm_tile_buf[e] (ping-pong, per QR engine)
                      |   |   |                 | H row by row, then the y elements
                      |   |   |                 v
                      |   |   |       vtm_qr_engine[e] (CORDIC 2D / 3D / 4D-2D)
                      |   |   |                 | R, z
                      |   |   |                 v
                      |   |   +------ vtm_rz_dist (R per group, sequence numbers, lane credits)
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

## Repository

- `rtl/` one folder per unit, `rtl/pkg` (shared package), `rtl/common` (FIFOs, arbiters, credit
  counters, synchronisers, RAM and clock-gate wrappers); `rtl/vtm.f` lists the design.
- `dv/` reference model (`dv/model`, C++ over DPI-C), bound checkers, unit and top-level tests,
  formal proofs (`dv/formal`), make fragments (`dv/mk`).
- `syn/` SDC and OpenROAD flow settings (asap7); `lint/` waivers with reasons; `sw/` register
  header and a small driver.

## Build and test

Needs Verilator 5.052, slang, Yosys with read_slang, Verible, SymbiYosys, g++ and Python 3 with
NumPy; the layout targets need the OpenROAD flow scripts in `FLOW_HOME`.

```
make lint    # Verilator -Wall and slang on every lint top, Verible format check
make elab    # Yosys read_slang: no latch, combinational loop, undriven or multiply driven net
make test    # every self-checking test in TESTS, fixed seeds, one summary line
make formal  # SymbiYosys proofs of the FIFO, round-robin arbiter and credit counter
```

The test command is `make test`; `.ci/run` runs `make lint`, `make elab` and `make test` on a
clean clone. A test on the known-failures list (`dv/known_failures.txt`, also in
`doc/known-issues.rst`) is reported and does not fail the run; any other failure does.

## Measured results

Figures come from the make target named beside them; `doc/synthesis.rst` and
`doc/performance.rst` give the conditions.

- Unit synthesis on asap7 at 2 ns before placement (`make syn-unit UNIT=<unit>`): the job
  manager, read DMA, write DMA, R/z distributor and output reorder meet setup at both corners
  (`doc/synthesis.rst` has the cell counts and slacks).
