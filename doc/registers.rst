Registers
=========

General rules
-------------

- The register file ``vtm_regs`` is in the core clock domain. The APB4 subordinate reaches it
  through ``vtm_apb_cdc`` (:doc:`integration`); every APB transfer has wait states (PREADY low)
  while the request and the response cross.
- The window is 4 KB (APB_AW = 12 address bits). Registers are 32 bits wide at word-aligned
  offsets; an access with PADDR[1:0] not zero addresses no register and answers PSLVERR.
- PSTRB is honoured per byte on every writable register: a byte whose strobe is low keeps its
  value in RW fields and writes 0 into W1C and W1P fields (no clear, no pulse). A refused-write
  check (below) applies to the merged value, the bytes written combined with the bytes kept. A
  write with PSTRB = 0 changes nothing and answers as a full write of the merged value would.
  PPROT is ignored.
- Reserved bits of a mapped register read 0 and ignore writes. Software writes them 0.
- PSLVERR is 1, the read data is 0 and the write has no effect for:

  - a read or a write of an offset that is not mapped in this configuration, or that is not a
    multiple of 4;
  - a write of a read-only (RO) register;
  - the register blocks of rings at or above NUM_RINGS;
  - in the debug windows: the counters of QR engines at or above NUM_QR and of lanes at or
    above NUM_LANES, counter indices that are not assigned, and capture survivor entries at or
    above K_MAX;
  - the refused writes that the field descriptions below name (a value out of range, or a
    write in a ring state that does not allow it).

- Access types: RO read-only; RW read/write; W1C write 1 to clear, writing 0 has no effect;
  W1P write 1 to cause a single-cycle pulse, reads 0.
- Reset values apply after ``rst_ni`` (core domain reset). The APB reset ``presetn_i`` resets only
  the APB side of the crossing.

Map
---

=============  ============  ======  ===========  ==============================================
Offset         Name          Access  Reset        Content
=============  ============  ======  ===========  ==============================================
0x000          ID            RO      0x5654_4D31  identification, ASCII "VTM1"
0x004          VERSION       RO      0x0001_0000  release, [31:16] major, [15:0] minor
0x008          CONFIG        RO      see below    shipped configuration
0x00C          CONFIG2       RO      see below    shipped configuration, continued
0x010          CTRL          RW      0x0000_0000  global control
0x014          AXI_ATTR      RW      0x0000_0303  AXI cache and protection attributes
0x018 - 0x01C  (none)        -       -            not mapped
0x020          IRQ_STATUS    W1C     0x0000_0000  interrupt status
0x024          IRQ_ENABLE    RW      0x0000_0000  interrupt enable
0x028          RING_DONE     W1C     0x0000_0000  per-ring job done
0x02C          RING_ERR      W1C     0x0000_0000  per-ring job error
0x030 - 0x0FC  (none)        -       -            not mapped
0x100 + 0x40r  ring r        -       -            ring r registers, r = 0 .. NUM_RINGS-1
0x300 - 0x3FC  (none)        -       -            not mapped
0x400 - 0x7FC  counters      -       -            performance counters (below)
0x800 - 0xBFC  trace         -       -            trace (below)
0xC00 - 0xFFC  capture       -       -            capture (below)
=============  ============  ======  ===========  ==============================================

Ring r's block occupies 0x100 + 0x40 * r to 0x13C + 0x40 * r; in the test-chip configuration
(two rings) the blocks of rings 2 to 7 (0x180 - 0x2FC) are not mapped.

==========  ============  ======  ===========  ================================================
Offset      Name          Access  Reset        Content
==========  ============  ======  ===========  ================================================
+0x00       BASE_LO       RW      0x0000_0000  ring base address bits 31:6
+0x04       BASE_HI       RW      0x0000_0000  ring base address bits 39:32
+0x08       SIZE          RW      0x0000_0000  descriptors in the ring
+0x0C       PROD          RW      0x0000_0000  producer index (doorbell)
+0x10       CONS          RO      0x0000_0000  consumer index
+0x14       CTRL          RW/W1P  0x0000_0000  ring control
+0x18       STATE         RO      0x0000_0000  ring state
+0x1C       ERR_CODE      RO      0x0000_0000  status code of the last halt or abort
+0x20       ERR_ADDR_LO   RO      0x0000_0000  failing address bits 31:0
+0x24       ERR_ADDR_HI   RO      0x0000_0000  failing address bits 39:32
+0x28       DONE_COUNT    RO      0x0000_0000  completed jobs
+0x2C       BW_RATE       RW      0x0000_0000  bandwidth regulation: enable and refill rate
+0x30       BW_BURST      RW      0x0000_0040  bandwidth regulation: bucket cap in beats
+0x34       BW_LEVEL      RO      0x0040_0000  bandwidth regulation: token level
+0x38-0x3C  (none)        -       -            not mapped
==========  ============  ======  ===========  ================================================

Global registers
----------------

ID (0x000, RO)
   [31:0] 0x5654_4D31.

VERSION (0x004, RO)
   [31:16] major 1, [15:0] minor 0: 0x0001_0000.

CONFIG (0x008, RO)
   ====== ========= =====================================================
   Bits   Field     Value
   ====== ========= =====================================================
   3:0    NUM_QR    number of QR engines
   7:4    NUM_LANES number of detection lanes
   12:8   K_MAX     largest K
   14:13  MOD_MAX   largest constellation, ``vtm_mod_e``
   15     (none)    reserved, 0
   19:16  NUM_RINGS number of descriptor rings
   23:20  AXI_BYTES log2(AXI_DW / 8)
   31:24  TRACE     log2(TRACE_DEPTH)
   ====== ========= =====================================================

   Macro-cell configuration: 0x0B48_7042. Test-chip configuration: 0x0632_4411.
   The TRACE field gives log2 of the trace RAM's entries (TRACE_DEPTH).

CONFIG2 (0x00C, RO)
   [7:0] REORDER_DEPTH (macro-cell 128: 0x0000_0080; test-chip 16: 0x0000_0010); [31:8] reserved.

CTRL (0x010, RW)
   [0] LLR_INV: 0 = a positive LLR means bit 0 is more likely; 1 = the sign is inverted. The value
   is sampled when a job starts (its validated descriptor enters a job context and the ring's
   tile generator), so it applies to jobs that start after the write; a job in flight keeps the
   value it started with.

   [1] CG_DIS: 1 = coarse clock gating off: the clocks of the QR engines with their rotation
   replays and of the detection lanes run in every cycle; 0 (reset) = each of these units' clock
   stops while the unit holds no work and is offered none, after a hang-over of a few cycles
   (:doc:`integration`, "Clock gating"). Gating never changes a result or a cycle count; the bit
   only changes power and the gated-cycle counters (engine counter GATED, lane counter GATED).
   It applies from the fourth cycle after the write. The input ``test_mode_i`` = 1 also keeps
   every clock on.

   [31:2] reserved.

AXI_ATTR (0x014, RW, reset 0x0000_0303)
   [3:0] ARCACHE (reset 0b0011, bufferable and modifiable), [6:4] ARPROT (reset 0),
   [11:8] AWCACHE (reset 0b0011), [14:12] AWPROT (reset 0), [31:15] reserved. Sampled for every
   burst when its address is issued; software changes it only while no ring is RUNNING,
   DRAINING or ABORTING.

IRQ_STATUS (0x020, W1C)
   ==== ============== ===========================================================
   Bit  Name           Set by
   ==== ============== ===========================================================
   0    JOB_DONE       a job whose descriptor has the flag "interrupt on done" completed
                       with status ST_OK (also when its status write-back then fails)
   1    JOB_ERR        a ring reached HALTED, or an abort completed (the ring reached
                       STOPPED through ABORTING)
   2    CNT_OVF        a performance counter overflowed (its CNT_OVFn flag was set)
   3    TRACE_FULL     the trace RAM filled (TRACE_COUNT reached TRACE_DEPTH)
   31:4 (none)         reserved
   ==== ============== ===========================================================

   A bit is set by its event and cleared by writing 1. If an event and a clearing write fall on
   the same cycle, the bit stays set.

IRQ_ENABLE (0x024, RW)
   [3:0] enable for the IRQ_STATUS bit of the same number; [31:4] reserved. Each interrupt output
   is a register of (IRQ_STATUS[i] and IRQ_ENABLE[i]): ``irq_done_o`` bit 0, ``irq_error_o``
   bit 1, ``irq_cnt_ovf_o`` bit 2, ``irq_trace_full_o`` bit 3.

RING_DONE (0x028, W1C)
   Bit r is set together with IRQ_STATUS.JOB_DONE when ring r raised it. Bits at and above
   NUM_RINGS read 0.

RING_ERR (0x02C, W1C)
   Bit r is set together with IRQ_STATUS.JOB_ERR when ring r raised it. Bits at and above
   NUM_RINGS read 0.

   IRQ_STATUS and RING_DONE / RING_ERR are independent registers; software clears both (see the
   interrupt service sequence below).

Ring registers
--------------

The state names are those of ``vtm_ring_state_e`` (:doc:`descriptor`, ring state machine). A
ring is *configurable* in IDLE, STOPPED and HALTED, and *active* in RUNNING, DRAINING and ABORTING.

BASE_LO (+0x00, RW)
   [31:6] ring base address bits 31:6; [5:0] read 0 (rings are 64-byte aligned). A write while
   the ring is active is refused (PSLVERR).

BASE_HI (+0x04, RW)
   [7:0] ring base address bits 39:32; [31:8] reserved. A write while the ring is active is
   refused (PSLVERR).

SIZE (+0x08, RW)
   [15:0] number of descriptors in the ring, 2 .. 65535; [31:16] reserved. A write while the ring
   is active, or of a value below 2, is refused (PSLVERR). An accepted write also sets PROD, CONS
   and the ring's internal fetch pointer to 0. Descriptor i of the ring is at base + 64 * i.

PROD (+0x0C, RW)
   [15:0] producer index: the index of the ring entry that software will fill next; [31:16]
   reserved. Software writes descriptors at entries CONS .. PROD-1 (wrapping) and then writes the
   new PROD: this write is the doorbell. A value not below SIZE is refused (PSLVERR). Writes are
   accepted in every state; the ring fetches descriptors only while RUNNING. Indices run
   0 .. SIZE-1 and wrap to 0. The ring is empty when PROD equals CONS, so at most SIZE-1
   descriptors are outstanding; software must not write a PROD that passes CONS.

CONS (+0x10, RO)
   [15:0] consumer index: the index of the next descriptor the block will complete. It advances
   by one (wrapping at SIZE) for every completed job, in ring order. After a halt caused by a
   descriptor (ST_BAD_DESC, ST_DESC_ERR) it points at that descriptor.

CTRL (+0x14, RW and W1P)
   ====== =========== ====== ==============================================================
   Bits   Field       Access Meaning
   ====== =========== ====== ==============================================================
   0      ENABLE      RW     1 starts the ring (IDLE, STOPPED, HALTED to RUNNING) in a
                             write with DRAIN, ABORT and STEP 0; 0 while RUNNING acts as
                             DRAIN
   1      DRAIN       W1P    finish the jobs in flight, fetch no new descriptor, then STOPPED
   2      ABORT       W1P    kill the ring's active jobs, then STOPPED; wins over DRAIN and
                             ENABLE = 0 in the same write
   3      STEP_MODE   RW     single-step mode: each tile of the ring's jobs waits for STEP
   4      STEP        W1P    dispatch one more tile in single-step mode (one held credit)
   7:5    (none)             reserved
   11:8   WEIGHT      RW     tiles per round-robin turn; 0 is treated as 1
   31:12  (none)             reserved
   ====== =========== ====== ==============================================================

   A write with ENABLE = 1 while SIZE is below 2 is refused (PSLVERR) as a whole. ENABLE, DRAIN,
   ABORT, STEP_MODE and STEP are in byte 0: a write with PSTRB[0] = 0 changes only WEIGHT (byte 1)
   and has no effect on the ring state. The effect of each write in each state is the transition
   table of :doc:`descriptor`. So a DRAIN, ABORT or STEP write that carries ENABLE = 1 for a
   RUNNING or DRAINING ring leaves the ring HALTED or STOPPED if it halted or stopped before the
   write arrived.

   Single-step: single-step applies to the ring while STEP_MODE is 1, and to a job whose
   descriptor sets flag 3 while that job is in the ring's tile generator (from its start, trace
   event START, until its last tile is dispatched). While it applies, the tile generator offers
   a tile only when the ring holds a step credit, and the dispatch of that tile uses the credit.
   A STEP write gives the credit; a write with STEP = 1 and STEP_MODE = 1 gives it in every ring
   state, a write with STEP = 1 and STEP_MODE = 0 only while a job with flag 3 is in the tile
   generator (STEP_MODE is in the same byte as STEP: a STEP write also writes STEP_MODE).

   - A STEP written while no tile waits (the next tile is still being formed, no job has started
     yet, or the ring is IDLE, STOPPED or HALTED with STEP_MODE 1) is held as one credit and
     lets the next tile go as soon as it is ready.
   - The ring holds at most one credit. A STEP written while the credit is held and not used
     in that cycle has no effect (it does not add a second credit); a STEP written in the cycle
     in which a tile dispatch uses the held credit gives the next credit.
   - The held credit is dropped, and a STEP write has no effect, while single-step does not
     apply: STEP_MODE is 0 and no job with flag 3 is in the tile generator. So a CTRL write with
     STEP_MODE = 0 drops the credit unless such a job is there, and with STEP_MODE 0 the credit
     is dropped when a flag-3 job's last tile is dispatched.
   - The held credit is also dropped by the reset, by an ABORT write that the ring accepts
     (RUNNING or DRAINING, no error pending), and while the ring has a killed job in a job
     context (abort, or an H or y read, LLR write or status write error, until every killed job
     has completed or been discarded); a STEP written meanwhile has no effect.
   - DRAIN does not change the credit: the active jobs still need their STEP writes, and a
     credit held when the ring reaches STOPPED stays held while STEP_MODE is 1.

   The top-level test of single-step is ``top_dbg_step`` (:doc:`testplan`).

STATE (+0x18, RO)
   [2:0] ``vtm_ring_state_e``: 0 IDLE, 1 RUNNING, 2 DRAINING, 3 ABORTING, 4 STOPPED, 5 HALTED.
   From an error until nothing of the ring is in flight the state keeps reading RUNNING or
   DRAINING; it then changes to HALTED.

ERR_CODE (+0x1C, RO)
   [3:0] ``vtm_status_e`` of the last halt, or ST_ABORTED after an abort completed. Unchanged
   until the next halt or abort; 0 after reset.

ERR_ADDR_LO (+0x20, RO), ERR_ADDR_HI (+0x24, RO)
   The failing address of the last halt, bits 31:0 and 39:32 ([7:0] of ERR_ADDR_HI). For
   ST_BAD_DESC and ST_DESC_ERR: the descriptor address. For ST_RD_ERR: ARADDR of the first failing
   read burst of the job. For ST_WR_ERR: AWADDR of the first failing write burst of the job, or the
   status word address if the status write failed. Unchanged by an abort.

DONE_COUNT (+0x28, RO)
   [31:0] number of jobs of the ring completed with any status (ST_OK, ST_RD_ERR, ST_WR_ERR,
   ST_ABORTED), counted when CONS advances; wraps at 2^32. Jobs halted by a descriptor error are
   not completed and not counted.

BW_RATE (+0x2C, RW, reset 0x0000_0000)
   ====== =========== ============================================================================
   Bits   Field       Meaning
   ====== =========== ============================================================================
   16:0   RATE        tokens added per core cycle, unsigned Q1.16 AXI data beats: RATE / 65536
                      beats per cycle, 0 .. 0x1_0000 (one beat per cycle, the whole bus). A step of
                      1 is 1/65536 of the bus (0.0015 %); 1 % of the bus is 655 (0.9995 %).
   30:17  (none)      reserved
   31     EN          1 = the ring's bandwidth is regulated; 0 (reset) = it is not
   ====== =========== ============================================================================

   A write with RATE above 0x1_0000 is refused (PSLVERR) as a whole. The register may be written
   in every ring state.

BW_BURST (+0x30, RW, reset 0x0000_0040)
   [15:0] BURST: the bucket's cap in AXI data beats, 64 .. 65535 (BW_BURST_MIN = 64 is above the
   cost of the largest item of either configuration, so a full bucket always pays for the next
   item). A write of a value below 64 is refused (PSLVERR). [31:16] reserved. The register may
   be written in every ring state.

BW_LEVEL (+0x34, RO, reset 0x0040_0000)
   [31:0] the ring's token level, unsigned Q16.16 beats: [31:16] whole beats, [15:0] fraction.
   Never above BURST * 65536 and never negative. It reads BURST * 65536 while EN is 0.

Bandwidth regulation. Each ring has a token bucket that counts AXI data beats (one beat is
AXI_DW bits: 16 bytes in the macro-cell configuration, 8 in the test chip).

- While BW_RATE.EN is 0 the bucket is held full (level BURST) and the ring is never throttled:
  the ring behaves exactly as without regulation, cycle for cycle.
- While EN is 1 the level gains RATE / 65536 beats in every core cycle, up to BURST. When one
  of the ring's items is dispatched its cost (whole beats, below) is subtracted in the same
  cycle. A tile may be dispatched only when the level's whole beats are at least its cost; a
  descriptor read only when they are at least its cost plus the largest tile cost of the
  configuration (23 beats in the macro-cell configuration, 39 in the test chip: the bound of
  a tile of 4 x 4 H, four y vectors and 128 LLR bytes at the worst address offsets, plus one),
  because a tile of the ring may be dispatched in the same cycle. So the level never goes
  negative. A ring whose level is below the threshold of its next item is *throttled*: its
  tile takes no turn in the weighted round-robin between rings (the other rings' tiles take its
  turns, as for a ring whose tile cannot go for lack of a slot) and its next descriptor read
  waits; the ring takes part again as soon as the level reaches the threshold. Nothing of the
  ring already dispatched is held, and no other ring waits for it.
- Timing. The decision is registered: a regulated ring's tile can be dispatched from the
  second cycle it is offered (in the first the ring keeps its turn, as while its next tile is
  being computed) and its descriptor read from the second cycle of its request; a charge
  reaches the level one cycle after the dispatch, and the fraction's carry into the whole beats
  one cycle after the refill that makes it. BW_LEVEL shows the level without the charges of
  the last cycle. With EN = 0 none of this applies.
- Items and their costs, with B = AXI_DW / 8 bytes per beat and beats(a, n) =
  floor(((a mod B) + n + B - 1) / B), the beats that a run of n bytes starting at byte address a
  occupies:

  - a descriptor read: 64 / B beats (4 in the macro-cell configuration, 8 in the test chip),
    charged when the ring's descriptor request is taken;
  - a tile, charged when the tile is dispatched (taken by the dispatcher): beats(H address,
    4 * NR * NT) for a TILE_H tile; for its n y vectors beats(y address, 4 * NR * n) when the y
    vectors are contiguous (Y_STRIDE = 4 * NR), else the sum of beats(y address + j * Y_STRIDE,
    4 * NR) over j = 0 .. n - 1; beats(LLR address of the tile, n * NT * m) for its LLRs; and 1
    beat for the status write when the tile is the job's last and the descriptor asks for
    status write-back.

  The costs are known when the item is dispatched, so the regulation needs nothing from the
  AXI side. The LLR cost of a tile counts the tile's LLR bytes as if written alone; the write
  DMA may share a beat between the LLRs of two tiles, so the beats written can be slightly
  fewer than the beats charged.
- A write of BW_RATE or BW_BURST takes effect within 3 cycles of the register write (the
  register file registers it, the job manager registers EN and RATE once more; BURST caps the
  level from the cycle after the register file's update, so BW_LEVEL is never above BW_BURST).
  The level is kept: a new RATE changes only the refill from then on, and a new BURST below the
  level lowers the level to BURST (the cap drops the tokens above it, as it does for the
  refill). Setting EN to 0 fills the bucket; setting EN to 1 starts from a full bucket. No token
  is counted twice or lost by a write otherwise.
- DRAIN, ABORT, single-step and errors work on a throttled ring as on any other. A drained ring
  finishes its jobs at its regulated rate. An abort kills the ring's jobs at once; tiles not yet
  dispatched are never dispatched and cost nothing. In single-step mode a tile needs both the
  step credit and its tokens.
- The ring's throttled cycles are counted by counter THROTTLED of the ring (index 80 + r), and
  its entries into and exits from the throttled state are trace events of kind THROTTLE.

Performance counters
--------------------

The counter window holds one control register, three overflow registers and CNT_NUM (88)
counter indices. Every counter is 32 bits, RW, reset 0x0000_0000, at
CNT0 + 4 * i = 0x500 + 4 * i. Indices 0 - 15 are global, 16 + 16 * e + n belong to QR engine e
(its tile buffer, engine and rotation replay), 48 + 8 * l + n to lane l, 80 + r to ring r.

=============  ============  ======  ===========  ==============================================
Offset         Name          Access  Reset        Content
=============  ============  ======  ===========  ==============================================
0x400          CNT_CTRL      RW/W1P  0x0000_0000  run and clear
0x404 - 0x40C  (none)        -       -            not mapped
0x410          CNT_OVF0      W1C     0x0000_0000  overflow flags of counters 0 - 31
0x414          CNT_OVF1      W1C     0x0000_0000  overflow flags of counters 32 - 63
0x418          CNT_OVF2      W1C     0x0000_0000  [23:0] flags of counters 64 - 87
0x41C - 0x4FC  (none)        -       -            not mapped
0x500 + 4i     CNT i         RW      0x0000_0000  counter i, i below (others not mapped)
0x660 - 0x7FC  (none)        -       -            not mapped
=============  ============  ======  ===========  ==============================================

CNT_CTRL (0x400, RW and W1P)
   [0] RUN (RW): 1 = every counter counts its event; 0 = every counter holds its value.
   [1] CLEAR (W1P): every counter and every overflow flag becomes 0 in the same cycle; with
   RUN = 1 written in the same write the counters count from 0 from the next cycle. Reads 0.
   [31:2] reserved.

   Events are registered once before they are counted, the same number of cycles for every
   counter, so a RUN write freezes all counters at one and the same cycle: the values read
   afterwards are one consistent snapshot. While RUN is 0 no counter changes except by a
   write.

CNT_OVF0 - CNT_OVF2 (0x410 - 0x418, W1C)
   Bit i mod 32 of CNT_OVF(i / 32) is the sticky overflow flag of counter i: set when an
   addition carries out of bit 31 (the counter keeps the low 32 bits and goes on counting),
   cleared by writing 1 or by CNT_CTRL.CLEAR. Setting a flag sets IRQ_STATUS.CNT_OVF in the
   same cycle (and raises ``irq_cnt_ovf_o`` when IRQ_ENABLE bit 2 is set). Flags of counters
   that are not mapped read 0. An overflow and a clearing write in the same cycle leave the
   flag set.

CNT i (0x500 + 4 * i, RW)
   [31:0] the count. A write loads the value (per byte by PSTRB) whether RUN is 0 or 1; an
   event of the same cycle is lost. Loading a value near 2^32 lets a test reach an overflow
   quickly.

Counter indices. A cycle counts when the condition holds at a rising clock edge; "sum" counters
add a value per vector. The conditions come from the handshakes between the units (valid,
ready, credit) unless the column says "unit": then the unit drives a status output for it.

=====  ================  ===========================================================================
Index  Name              Counts
=====  ================  ===========================================================================
0      CYCLES            cycles
1      RD_BEATS          AXI read data beats taken (RVALID and RREADY)
2      WR_BEATS          AXI write data beats taken (WVALID and WREADY)
3      RD_BUSY           cycles with a read burst outstanding (AR taken, RLAST not yet taken)
                         or ARVALID
4      RD_NO_ID          cycles with 16 read bursts outstanding: no read ID free
5      RD_AR_STALL       cycles with ARVALID and not ARREADY
6      WR_BUSY           cycles with a write burst outstanding (AW taken, B not yet taken),
                         AWVALID or WVALID
7      WR_NO_ID          cycles with 8 write bursts outstanding: no write ID free
8      WR_AW_STALL       cycles with AWVALID and not AWREADY
9      WR_W_STALL        cycles with WVALID and not WREADY
10     DIST_BUSY         vectors sent by the distributor to a lane
11     DIST_NO_CREDIT    cycles in which the distributor's next vector is offered and no lane
                         has a credit (unit: ``vtm_rz_dist``)
12     DIST_NO_SLOT      cycles in which the distributor's next vector is offered and no output
                         reorder slot is free (unit: ``vtm_rz_dist``)
13     JM_TILES          tile commands taken by the tile buffers
14     JM_DESCS          descriptors fetched (last descriptor beat from the read DMA)
15     (none)            not mapped
=====  ================  ===========================================================================

Counters of QR engine e, index 16 + 16 * e + n (e = 0 .. NUM_QR-1; n = 11 .. 15 not mapped):

=====  ================  ===========================================================================
n      Name              Counts
=====  ================  ===========================================================================
0      TB_BUSY           cycles in which the tile buffer holds a tile: a tile command taken whose
                         last element (TILE_H) or last y vector (TILE_Y) has not yet been taken by
                         the QR engine or the rotation replay
1      TB_STARVED        cycles with TB_BUSY and no element offered to the QR engine and no y
                         vector offered to the rotation replay: the tiles wait for read data
2      QR_BUSY           cycles in which the QR engine holds a tile: first element taken, last
                         output vector not yet taken
3      QR_STARVED        cycles with TB_BUSY in which the engine is ready and no element is offered
4      QR_BLK_DIST       cycles with an output vector offered and the distributor not ready
5      QR_BLK_DIR        cycles with a direction record offered and the replay's direction store
                         not ready (rotation replay)
6      REP_BUSY          cycles in which the rotation replay holds a y vector (rotation replay)
7      REP_STARVED       cycles in which the replay is ready and no y vector is offered (rotation
                         replay)
8      REP_BLOCKED       cycles with a replay output offered and the distributor not ready
                         (rotation replay)
9      QR_TILES          tiles delivered by the engine (last output vector taken)
10     GATED             cycles in which the clock of the QR engine and its rotation replay is
                         gated off (enable of the engine's clock gate low)
=====  ================  ===========================================================================

Counters 5 to 8 come from the rotation replay's handshakes (:doc:`units/vtm_dbg`). The replay
accepts every direction record in the cycle it is offered (each record has an entry of its
own), so QR_BLK_DIR stays 0 in this design.

Counters of lane l, index 48 + 8 * l + n (l = 0 .. NUM_LANES-1):

=====  ================  ===========================================================================
n      Name              Counts
=====  ================  ===========================================================================
0      BUSY              cycles in which the lane holds a vector: sent by the distributor, its
                         LLRs not yet taken by the output reorder
1      STARVED           cycles in which the first level stage is ready and the lane's input FIFO
                         is empty (unit: ``vtm_lane``)
2      BLOCKED           cycles with the lane's output offered and the output reorder not ready
3      DP_HOLD           cycles in which a level stage offers a vector context, K-Best path or
                         discarded path to the discarded-path unit and it is not ready: the lane
                         is held by a long discarded-path list (unit: ``vtm_lane``)
4      VECTORS           vectors delivered (output taken by the output reorder)
5      DP_USED           sum of ``dp_used`` of the delivered vectors (discarded paths that filled
                         a minimum-PED table entry)
6      RELAXED           sum of ``relaxed_fills`` of the delivered vectors (entries filled by
                         the relaxed rule)
7      GATED             cycles in which the lane's clock is gated off (enable of the lane's clock
                         gate low)
=====  ================  ===========================================================================

The GATED counters of engines and lanes count the cycles whose rising clock edge the unit's
clock gate suppresses. They stay 0 while CTRL.CG_DIS is 1 or ``test_mode_i`` is 1.

Counters of ring r, index 80 + r (r = 0 .. NUM_RINGS-1; indices 80 + NUM_RINGS .. 87 not mapped):

=====  ================  ===========================================================================
Index  Name              Counts
=====  ================  ===========================================================================
80+r   THROTTLED         cycles in which ring r is throttled: its BW_RATE.EN is 1 and it has a tile
                         offered to the dispatcher or a descriptor read to request, and its token
                         level is below that item's threshold (either, when it has both; see
                         "Bandwidth regulation")
=====  ================  ===========================================================================

Trace
-----

The trace records time-stamped job and tile events in a RAM of TRACE_DEPTH entries (CONFIG.TRACE
gives log2(TRACE_DEPTH): 2048 entries in the macro-cell configuration, 64 in the test-chip). An
entry is read through TRACE_DATA0 - TRACE_DATA2 at the read pointer TRACE_RPTR.

=============  ==============  ======  ===========  ============================================
Offset         Name            Access  Reset        Content
=============  ==============  ======  ===========  ============================================
0x800          TRACE_CTRL      RW/W1P  0x0000_0000  enable, mode, clear
0x804          TRACE_FILTER    RW      0x00FF_01FF  event kinds and rings recorded
0x808          TRACE_STATUS    RO      0x0000_0000  full, wrapped
0x80C          TRACE_WPTR      RO      0x0000_0000  entry written next
0x810          TRACE_COUNT     RO      0x0000_0000  entries stored
0x814          TRACE_DROPPED   RO      0x0000_0000  events lost at the event queue
0x818          TRACE_RPTR      RW      0x0000_0000  entry shown in TRACE_DATA0 - 2
0x81C          (none)          -       -            not mapped
0x820          TRACE_DATA0     RO      undefined    entry at TRACE_RPTR: timestamp
0x824          TRACE_DATA1     RO      undefined    entry at TRACE_RPTR: kind, ring, engine, tag
0x828          TRACE_DATA2     RO      undefined    entry at TRACE_RPTR: argument; read side
                                                    effect: TRACE_RPTR advances
0x82C - 0xBFC  (none)          -       -            not mapped
=============  ==============  ======  ===========  ============================================

TRACE_CTRL (0x800, RW and W1P)
   [0] EN (RW): 1 = events are recorded. [1] WRAP (RW): 0 = stop when full (once TRACE_COUNT
   reaches TRACE_DEPTH no further entry is written); 1 = wrap (the oldest entry is overwritten
   and TRACE_STATUS.WRAPPED is set). [2] CLEAR (W1P): TRACE_WPTR, TRACE_COUNT, TRACE_RPTR,
   TRACE_DROPPED, TRACE_STATUS and the timestamp counter become 0 and the event queue is
   emptied; reads 0. [31:3] reserved. The RAM contents are not cleared.

TRACE_FILTER (0x804, RW, reset 0x00FF_01FF)
   [15:0] KINDS: bit k = 1 records events of kind k (kinds 0 - 9, below; bits 15:10 are stored and
   have no effect). The reset value records kinds 0 - 8 and not THROTTLE (kind 9): a regulated ring
   enters and leaves the throttled state about once per item, so with the bit set at reset its
   events would fill the trace and crowd out the job events; software that studies the regulation
   sets bit 9. [23:16] RINGS: bit r = 1 records events of ring r. [31:24] reserved. An event is
   recorded when both its kind bit and its ring bit are 1. The filter applies when the event
   happens; it never removes an entry.

TRACE_STATUS (0x808, RO)
   [0] FULL: TRACE_COUNT equals TRACE_DEPTH. [1] WRAPPED: in wrap mode an entry was
   overwritten since the last CLEAR. [31:2] reserved. FULL becoming 1 sets IRQ_STATUS.TRACE_FULL
   (and raises ``irq_trace_full_o`` when IRQ_ENABLE bit 3 is set); it happens once per CLEAR.

TRACE_WPTR (0x80C, RO)
   [log2(TRACE_DEPTH)-1:0] index of the entry written next; wraps at TRACE_DEPTH. In wrap mode
   with WRAPPED set it is also the index of the oldest entry.

TRACE_COUNT (0x810, RO)
   [log2(TRACE_DEPTH):0] entries stored since the last CLEAR, 0 .. TRACE_DEPTH (saturates).

TRACE_DROPPED (0x814, RO)
   [31:0] events lost because the event queue held an event of the same class, or because
   several events of one class happened in one cycle (below); saturates at 2^32 - 1. Events
   not recorded because of the filter, EN = 0 or a full trace in stop mode are not counted.

TRACE_RPTR (0x818, RW)
   [log2(TRACE_DEPTH)-1:0] index of the entry that TRACE_DATA0 - 2 show. A write (per byte by
   PSTRB) loads the entry; a read of TRACE_DATA2 advances the pointer by one (wrapping at
   TRACE_DEPTH) and loads the next entry. The entry is loaded within 2 cycles, before the next
   APB access can reach the register file.

TRACE_DATA0 (0x820, RO)
   [31:0] timestamp: core clock cycles since the last CLEAR (or reset) when the event happened,
   modulo 2^32.

TRACE_DATA1 (0x824, RO)
   [3:0] KIND (below); [6:4] RING; [7] ENGINE (QR engine of kinds TILE, QR_DONE and REP_DONE, else
   0); [15:8] reserved (0); [31:16] TAG: bits 15:0 of the job's descriptor word JOB_TAG (0 for kinds
   ABORT, STATE and THROTTLE). For DESC and for the ERROR of a failed descriptor the TAG is the
   JOB_TAG word as the descriptor read returned it (after ST_DESC_ERR, whatever the failing read
   returned for that word).

TRACE_DATA2 (0x828, RO)
   [19:0] ARGUMENT (below); [31:20] reserved (0). Reading it advances TRACE_RPTR.

====  ==========  ==============================================  ==============================
Kind  Name        Event                                           Argument
====  ==========  ==============================================  ==============================
0     DESC        a descriptor's last beat reached the job        0
                  manager (any status)
1     START       a validated descriptor started in a job         job context (ring * 2 + slot)
                  context
2     TILE        a tile command was taken by a tile buffer       job vector index of the
                                                                  tile's first vector
3     QR_DONE     the QR engine's last output vector of a tile    job vector index of the
                  was taken by the distributor                    tile's first vector
4     REP_DONE    the rotation replay finished a group: the last  job vector index of the
                  vector of a group's last tile left the replay   group's last tile's first
                                                                  vector
5     DONE        a job completed with ST_OK (CONS advanced)      status (ST_OK)
6     ERROR       a job completed with another status, or a       status ([3:0])
                  descriptor failed (ST_BAD_DESC, ST_DESC_ERR)
7     ABORT       a ring abort was accepted (the ring entered     0
                  ABORTING)
8     STATE       a ring's STATE changed                          [2:0] new state, [6:4] old
9     THROTTLE    a ring entered or left the throttled state      [0]: 1 entered, 0 left
                  (its THROTTLED counter's condition became 1
                  or 0)
====  ==========  ==============================================  ==============================

The job events DONE and ERROR come from the completion of a job in ring order (CONS advances):
a younger job that is killed and discarded without completing (after a failure of the older
job; it runs again when the ring is re-enabled) has no END event. The ERROR of a failed
descriptor comes when it fails validation or its read while the ring is RUNNING with no error
pending; a descriptor that arrives after DRAIN, ABORT or an error is discarded and has no ERROR
event.

Events that happen in one cycle. The events fall into classes, each with one queue register: DESC,
START, END (DONE and ERROR of a job that completed), ABORT (ABORT, and ERROR of a descriptor that
failed: the two never fall in one cycle of one ring), TILE, QR_DONE of each engine, REP_DONE of each
engine, STATE and THROTTLE. A round-robin arbiter writes one queued event per cycle into the RAM, so
a queue register waits at most one cycle per class. An event whose class register is still full, or
a second event of the same class in the same cycle (for example two rings changing state together:
the lowest ring is queued), is dropped and counted in TRACE_DROPPED. Entries are written in the
order the arbiter takes them; within a cycle's events the timestamps are equal. Tracing never holds
any unit.

Capture
-------

The capture unit is armed with (ring, job tag, vector index). The first vector that matches,
of a job whose descriptor sets flag 2 (capture), is frozen: its R and z as the lane receives
them, and, when the same vector leaves the lane, its final survivor list and LLRs.

=============  ==============  ======  ===========  ============================================
Offset         Name            Access  Reset        Content
=============  ==============  ======  ===========  ============================================
0xC00          CAP_CTRL        W1P     0x0000_0000  arm, disarm
0xC04          CAP_STATUS      RO      0x0000_0000  armed, pending, done, killed, lane
0xC08          CAP_RING        RW      0x0000_0000  [2:0] ring to match
0xC0C          CAP_TAG         RW      0x0000_0000  [15:0] job tag to match
0xC10          CAP_VEC         RW      0x0000_0000  [19:0] vector index to match
0xC14          CAP_PARAMS      RO      0x0000_0000  sizes of the captured vector
0xC18          CAP_COUNTS      RO      0x0000_0000  discarded paths used, relaxed fills
0xC1C          CAP_SEQ         RO      0x0000_0000  sequence number of the captured vector
0xC20 - 0xC3C  (none)          -       -            not mapped
0xC40 + 16i    CAP_R i j       RO      undefined    R[i][j], i, j = 0 .. 3
+ 4j
0xC80 + 4i     CAP_Z i         RO      undefined    z[i], i = 0 .. 3
0xC90 - 0xCBC  (none)          -       -            not mapped
0xCC0 + 4w     CAP_LLR w       RO      undefined    LLR bytes 4w .. 4w+3, w = 0 .. 7
0xCE0 - 0xCFC  (none)          -       -            not mapped
0xD00 + 16e    CAP_SURV e      RO      undefined    survivor e, e = 0 .. K_MAX-1 (three words)
0xE00 - 0xFFC  (none)          -       -            not mapped
=============  ==============  ======  ===========  ============================================

CAP_CTRL (0xC00, W1P)
   [0] ARM: clear PENDING, DONE and KILLED and set ARMED. [1] DISARM: clear ARMED and PENDING
   (DONE and the captured data are kept). ARM and DISARM written together act as DISARM alone.
   Reads 0.

CAP_STATUS (0xC04, RO)
   [0] ARMED: waiting for a matching vector at the lane input. [1] PENDING: R and z captured,
   waiting for the vector's LLRs. [2] DONE: R, z, survivor list and LLRs captured. [3] KILLED:
   the captured vector was killed (abort or error): its LLRs are those the lane computed, not
   written to memory. [5:4] LANE: lane that detected the captured vector (0 after ARM).
   [31:6] reserved.

   A vector matches when ARMED is 1, its job has descriptor flag 2 set, its ring equals
   CAP_RING, bits 15:0 of its job tag equal CAP_TAG and its job vector index equals CAP_VEC.
   The match clears ARMED and sets PENDING; the vector's output clears PENDING and sets DONE.

CAP_RING (0xC08, RW), CAP_TAG (0xC0C, RW), CAP_VEC (0xC10, RW)
   [2:0] ring, [15:0] job tag, [19:0] vector index of the vector to capture. Reserved bits read
   0. They may be written at any time and apply from the next cycle.

CAP_PARAMS (0xC14, RO)
   The captured vector's sizes in the layout of descriptor word SIZES: [2:0] NT, [6:4] NR,
   [9:8] constellation, [20:16] K.

CAP_COUNTS (0xC18, RO)
   [7:0] ``dp_used``, [15:8] ``relaxed_fills`` of the captured vector.

CAP_SEQ (0xC1C, RO)
   [15:0] the captured vector's global sequence number.

CAP_R i j (0xC40 + 16 * i + 4 * j, RO), CAP_Z i (0xC80 + 4 * i, RO)
   R[i][j] and z[i] as the lane received them (after the QR engine's normalisation of R):
   [15:0] real, [31:16] imaginary part, two's complement Q5.10. Entries below the diagonal read
   0. Entries of rows and columns at or above NT are those the distributor sent (0).

CAP_LLR w (0xCC0 + 4 * w, RO)
   LLR bytes 4w .. 4w+3 of the vector in memory order (layer-major, then bit), byte 4w + b in
   bits 8b+7:8b. Bytes at and above NT * m are 0.

CAP_SURV e (0xD00 + 16 * e: PED, + 4: SYM0, + 8: SYM1, RO)
   Entry e of the final survivor list (entry 0 is the hard decision; entries at and above
   min(K, number of paths) are 0). PED: [19:0] the path's PED, unsigned Q10.10. SYM0: [7:0]
   layer 0 real, [15:8] layer 0 imaginary, [23:16] layer 1 real, [31:24] layer 1 imaginary;
   SYM1: the same for layers 2 and 3. Each symbol is a sign-extended odd integer on the grid of
   the detection specification (0 = not decided). Offset + 12 is not mapped.

Programming sequences
---------------------

These sequences are written from the rules above; the software driver in ``sw/`` follows them
and its test checks the register accesses against them.

Initialisation
   Read ID (must be 0x5654_4D31), VERSION (major 1), CONFIG and CONFIG2.

Ring set-up (ring r configurable)
   1. Read STATE; it must be IDLE, STOPPED or HALTED.
   2. Write BASE_LO (base bits 31:6), BASE_HI (base bits 39:32), SIZE. PROD and CONS are now 0.
   3. Read DONE_COUNT: the reference from which completed jobs are counted.
   4. Write CTRL with WEIGHT and ENABLE = 1. The ring is RUNNING and empty.

Bandwidth regulation of ring r (any ring state)
   1. Write BW_BURST with the cap in beats (64 .. 65535).
   2. Write BW_RATE with EN = 1 and RATE = the ring's share of the bus times 65536 (for example
      655 for 1 %, 6554 for 10 %). The bucket starts full.
   3. To end the regulation write BW_RATE with EN = 0 (the bucket fills at once).

Job submission
   1. Read CONS and check that the ring is not full: PROD + 1 (wrapped at SIZE) differs from
      CONS.
   2. Write the 64-byte descriptor into memory at base + 64 * PROD, with the status word set to
      ST_PENDING; the write must be visible to the block's AXI reads before step 3.
   3. Repeat steps 1 and 2 for further descriptors if wanted, then write PROD with the index after
      the last descriptor written (the doorbell).

Completion by polling
   Each poll reads DONE_COUNT; when it has advanced (modulo 2^32) by the number of jobs submitted
   since the set-up, the jobs are complete. Otherwise the poll reads STATE; on HALTED or STOPPED
   it reads DONE_COUNT once more (jobs may complete between the two reads) and ends. Then read
   CONS, ERR_CODE, ERR_ADDR_LO and ERR_ADDR_HI as needed, and the status words in memory.

Interrupt service
   1. Read IRQ_STATUS; if it is not 0, write the value read back (clears the bits seen).
   2. Read RING_DONE; if not 0, write the value back. Read RING_ERR; if not 0, write the value
      back.
   3. For each ring with a bit set, read DONE_COUNT (and STATE and the error registers for a
      RING_ERR bit). An event after step 1 sets the bits again and raises the interrupt again.

Drain
   Read STATE. If RUNNING, write CTRL with DRAIN = 1 (WEIGHT and ENABLE as before). Unless the
   state is already STOPPED or HALTED, read STATE until STOPPED (or HALTED if a job of the ring
   failed meanwhile).

Abort
   Read STATE. If RUNNING or DRAINING, write CTRL with ABORT = 1 (WEIGHT and ENABLE as before).
   Read STATE until STOPPED (HALTED if an error was pending before the abort). Then write
   IRQ_STATUS with JOB_ERR, write RING_ERR with bit r, and read RING_ERR: bits of other rings that
   are still set are errors to service although the JOB_ERR status bit is now clear.

Restart after STOPPED or HALTED
   Optionally repair the descriptor at CONS (after ST_BAD_DESC or ST_DESC_ERR). Read STATE (STOPPED
   or HALTED), then write CTRL with WEIGHT and ENABLE = 1. The ring fetches from CONS again; PROD
   is unchanged.

Counter snapshot
   1. Write CNT_CTRL with RUN = 0 (all counters stop at the same cycle).
   2. Read the counters wanted and CNT_OVF0 - CNT_OVF2.
   3. Write CNT_CTRL with RUN = 1 and CLEAR = 1 to count again from 0, or with RUN = 1 only to
      go on counting.

Counter overflow interrupt
   Read CNT_OVF0 - CNT_OVF2, write each non-zero value back (clears the flags seen), then write
   IRQ_STATUS with CNT_OVF.

Trace read-out
   1. Write TRACE_CTRL with EN = 0 (events after this are not recorded; the event queue empties
      within a few cycles).
   2. Read TRACE_STATUS and TRACE_COUNT. The oldest entry is TRACE_WPTR when WRAPPED is 1, else
      0.
   3. Write TRACE_RPTR with the oldest index, then read TRACE_DATA0, TRACE_DATA1 and
      TRACE_DATA2 for each of the TRACE_COUNT entries (the TRACE_DATA2 read moves to the next).
   4. Write TRACE_CTRL with CLEAR = 1 and EN = 1 (and WRAP as wanted) to trace again.

Capture
   1. Write CAP_RING, CAP_TAG and CAP_VEC, then CAP_CTRL with ARM = 1.
   2. Submit the job with descriptor flag 2 set.
   3. Read CAP_STATUS until DONE; then read CAP_PARAMS, CAP_R, CAP_Z, CAP_LLR and the survivor
      entries. Write CAP_CTRL with ARM = 1 to capture again.
