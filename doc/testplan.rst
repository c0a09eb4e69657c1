Test plan
=========

Method
------

Expected values come from the bit-true reference model (``dv/model``), written from this
specification, or from an independent implementation; never from the design. Tests are
self-checking, run by ``make run-<test>``, print ``TEST PASSED`` or ``TEST FAILED`` and exit
non-zero on failure. Random tests run on fixed seeds, with back-pressure on every AXI channel,
with errors injected by the memory model, with reset under traffic, and from random initial state
(``+verilator+rand+reset+2``). Assertions of the bound checkers are on in every test. Cover points
are covergroups read from the coverage data file. Both shipped configurations run the top-level
tests.

Status of each line: *exists* means the test is in the suite; *planned* means it has not been
written. Only ``sw_driver`` exists today; ``make run-sw_driver`` was run and printed
``TEST PASSED``. It checks ``sw/vtm_regs.h`` value by value against ``rtl/pkg/vtm_pkg.sv``,
compiles the driver with ``gcc -Wall -Wextra -Werror -Wpedantic`` and runs it against a C model
of the register block written from :doc:`registers`; it does not involve the RTL.

Features, tests and cover points
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 18 45 15

   * - Feature
     - Test
     - Cover points
     - Status
   * - Register map: offsets, reset values, access types, W1C, PSLVERR for unmapped offsets,
       read-only writes, refused writes, rings above NUM_RINGS and the windows of features not
       built
     - regs_access
     - every mapped offset read and written; every PSLVERR cause; every W1C bit cleared; CONFIG
       and CONFIG2 in both configurations
     - planned
   * - APB clock-domain crossing
     - apb_cdc
     - back-to-back transfers; clock ratios 5:1 and 1:1; PSLVERR returned; reset of both domains
       during traffic
     - planned
   * - Software header and driver against the register map
     - sw_driver
     - every register access of initialisation, ring set-up, descriptor write (each word
       checked against the layout), doorbell with wrap, ring full, completion by polling and by
       interrupt status, drain, abort, restart after a descriptor error, refused calls; both
       configurations' CONFIG; the model's own rule checks provoked to fail
     - exists, passes
   * - Ring set-up, doorbell, index wrap, ring full
     - ring_basic
     - SIZE 2 and 65535; PROD wrap; SIZE-1 descriptors outstanding; several descriptors per
       doorbell; SIZE write clears PROD and CONS
     - planned
   * - Descriptor validation
     - desc_validate
     - each of the ten rules of :doc:`descriptor` failing alone; the largest legal value of each
       field accepted; flags 2 and 3 ignored
     - planned
   * - Ring state machine
     - ring_fsm
     - every row of the transition table; ABORT with DRAIN in one write; ENABLE = 0 while
       RUNNING; restart from STOPPED and from HALTED
     - planned
   * - Weighted round-robin between rings
     - ring_wrr
     - weights 0, 1 and 15; all rings requesting; a ring joining and leaving
     - planned
   * - Read DMA: bursts, alignment, 4 KB, IDs, errors
     - rd_dma_unit
     - every start offset within a beat; ends not aligned; 4 KB and 16-beat splits; all 16 IDs
       in use; interleaved R data; SLVERR and DECERR on first, middle and last beat
     - planned
   * - Tile buffer input schedule
     - top_sizes
     - both slots; beats in any order; every NR x NT
     - planned
   * - QR decomposition against the model; the model against NumPy
     - qr_unit, model_qr_numpy
     - every NR x NT with NR >= NT; 40-cycle interval; latency below 200 cycles; zero and
       rank-deficient columns
     - planned
   * - Distributor: sequence numbers, reorder slots, lane credits
     - top_lanes
     - sequence number wrap; reorder buffer full; each lane chosen; no credit on any lane
     - planned
   * - Detection lane against the model
     - lane_unit
     - every NT x constellation x K; ties; fewer than K valid paths; bits without
       counter-hypothesis; size change between consecutive vectors
     - planned
   * - Output reorder and write DMA: order, packing, WSTRB, 4 KB, outstanding writes
     - top_wr
     - results out of order from every lane; bursts of 1 and 16 beats; partial first and last
       beats; 4 KB split; 8 writes outstanding; status write
     - planned
   * - LLR format and sign
     - top_llr
     - CTRL.LLR_INV 0 and 1, changed between jobs; clip 1 and 127; scale 0 and 65535; every
       constellation's bit order
     - planned
   * - Completion, interrupts, counters of completed jobs
     - top_irq
     - JOB_DONE with and without the flag; status write-back with and without the flag;
       RING_DONE and RING_ERR per ring; interrupt outputs with enable 0 and 1; event and clear
       on the same cycle
     - planned
   * - Drain and abort
     - ring_drain, ring_abort
     - drain with jobs in both contexts; abort in RUNNING and DRAINING; abort of an empty ring;
       abort with a descriptor fetch outstanding
     - planned
   * - Errors: descriptor, H and y read, LLR write, status write
     - top_errors
     - each error code; error in the first, a middle and the last job of a ring; error with the
       second context active; other rings unaffected
     - planned
   * - Reset under traffic and random initial state
     - top_reset
     - reset during reads, writes and APB transfers; start from random state
     - planned
   * - Performance targets (:doc:`performance`)
     - perf_throughput, perf_qr, perf_latency
     - measured cycles printed and compared with the targets
     - planned
   * - Counters, trace, capture, single-step
     - with the features
     - per the features' chapters
     - planned (features not built)

Corner cases of the requirements
--------------------------------

Each is a directed test on a fixed seed, checked against the reference model, in the macro-cell
configuration unless the test says otherwise. All five are planned; none has been written.

Ring abort while tiles of the ring are in all four lanes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Test ``ring_abort_lanes``, planned.

Ring 0 runs a long job (4 x 4 64-QAM, K = 10) and ring 1 another job. When every lane holds a
vector of ring 0 (seen by the lane occupancy cover point), ring 0 is aborted. Checks: ring 0
reaches STOPPED; its active jobs report ST_ABORTED in ring order; CONS and DONE_COUNT advance
past them; no LLR write of ring 0 is issued after the abort for the killed vectors; every
dispatched vector retires once (retire count equals dispatch count); ring 1's LLRs match the
model and its job completes ST_OK. Cover: abort with 4 of 4 lanes holding ring 0 vectors.

A zero or rank-deficient H column reaching CORDIC vectoring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Test ``qr_rank_deficient``, planned.

H with an all-zero column, H with two equal columns, and H with a column that becomes zero
after the first rotations, for NR x NT of 4 x 4, 4 x 2 and 2 x 2. Checks: R, z and LLRs equal
the model's bit for bit; no X; the QR engine keeps its interval; the lane completes the vector
(ties resolved by the fixed tie order). Cover: vectoring with a zero input pair at each stage.

Equal PEDs across the sorter with a fixed tie order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Test ``lane_ties``, planned.

Vectors built so that several children and several paths have equal PEDs at every level,
including the last-level 2K-1 expansion and the discarded-path sorter. Checks: survivor order
and LLRs equal the model, which applies the tie rule of the detection chapter. Cover: ties of
2 and of K paths at each level.

Back-to-back jobs changing NT, constellation and K in the same pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Test ``lane_size_change``, planned.

A ring holds consecutive single-tile jobs with (NT, constellation, K) changing every job. In
the test-chip configuration (one lane, so every vector shares the pipeline) the sequence is,
for example, (4, 64-QAM, 4), (1, QPSK, 1), (3, 16-QAM, 2), (2, 64-QAM, 3); in the macro-cell
configuration, (4, 64-QAM, 10), (1, QPSK, 1), (3, 256-QAM, 16), (2, 16-QAM, 4), with the jobs
spaced so that lane 0, the lowest-numbered lane with a credit, takes consecutive vectors.
Checks: every LLR equals the model; the stages drain between sizes; no vector of one size is
processed with another's parameters. Cover: each pair of consecutive (NT, constellation)
changes within one lane.

A read error on a descriptor in the middle of a ring while the reorder buffer is full
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Test ``desc_err_rob_full``, planned.

A ring of five jobs; the memory model returns SLVERR on the descriptor read of job 3 while the
write channel is back-pressured so that the reorder buffer is full. Checks: jobs 1 and 2
complete ST_OK with correct LLRs; the ring halts with ERR_CODE ST_DESC_ERR and ERR_ADDR the
address of descriptor 3; CONS points at descriptor 3; job 3 is not started and descriptors
4 and 5 are not fetched; after the descriptor is readable again and the ring is re-enabled,
jobs 3 to 5 complete ST_OK. Cover: descriptor error with the reorder buffer full.
