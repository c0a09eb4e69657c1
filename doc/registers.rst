Registers
=========

General rules
-------------

- The register file ``vtm_regs`` is in the core clock domain. The APB4 subordinate reaches it
  through ``vtm_apb_cdc`` (:doc:`integration`); every APB transfer has wait states (PREADY low)
  while the request and the response cross.
- The window is 4 KB (APB_AW = 12 address bits). Registers are 32 bits wide at word-aligned
  offsets; an access with PADDR[1:0] not zero addresses no register and answers PSLVERR.
- PSTRB is ignored: every write is a whole-word write. PPROT is ignored.
- Reserved bits of a mapped register read 0 and ignore writes. Software writes them 0.
- PSLVERR is 1, the read data is 0 and the write has no effect for:

  - a read or a write of an offset that is not mapped in this configuration, or that is not a
    multiple of 4;
  - a write of a read-only (RO) register;
  - every access to a window whose feature is not built: the performance counter window
    0x400 - 0x7FF, the trace window 0x800 - 0xBFF and the capture window 0xC00 - 0xFFF;
  - the register blocks of rings at or above NUM_RINGS;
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
0x400 - 0x7FC  counters      -       -            performance counters, not built: PSLVERR
0x800 - 0xBFC  trace         -       -            trace, not built: PSLVERR
0xC00 - 0xFFC  capture       -       -            capture, not built: PSLVERR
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
+0x2C-0x3C  (none)        -       -            not mapped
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
   The TRACE field gives the parameter value whether or not the trace is built.

CONFIG2 (0x00C, RO)
   [7:0] REORDER_DEPTH (macro-cell 64: 0x0000_0040; test-chip 16: 0x0000_0010); [31:8] reserved.

CTRL (0x010, RW)
   [0] LLR_INV: 0 = a positive LLR means bit 0 is more likely; 1 = the sign is inverted. The value
   is sampled when a job starts (its validated descriptor enters a job context and the ring's
   tile generator), so it applies to jobs that start after the write; a job in flight keeps the
   value it started with. [31:1] reserved.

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
                       with status ST_OK
   1    JOB_ERR        a ring reached HALTED, or an abort completed (the ring reached
                       STOPPED through ABORTING)
   2    CNT_OVF        a performance counter overflowed (counters not built: stays 0)
   3    TRACE_FULL     the trace RAM filled (trace not built: stays 0)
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
   0      ENABLE      RW     1 starts the ring (IDLE, STOPPED, HALTED to RUNNING);
                             0 while RUNNING acts as DRAIN
   1      DRAIN       W1P    finish the jobs in flight, fetch no new descriptor, then STOPPED
   2      ABORT       W1P    kill the ring's active jobs, then STOPPED; wins over DRAIN and
                             ENABLE = 0 in the same write
   3      STEP_MODE   RW     single-step mode: each tile of the ring's jobs waits for STEP
   4      STEP        W1P    dispatch one more tile in single-step mode (one held credit)
   7:5    (none)             reserved
   11:8   WEIGHT      RW     tiles per round-robin turn; 0 is treated as 1
   31:12  (none)             reserved
   ====== =========== ====== ==============================================================

   A write with ENABLE = 1 while SIZE is below 2 is refused (PSLVERR) as a whole. The effect of
   each write in each state is the transition table of :doc:`descriptor`.

   Single-step: while STEP_MODE is 1, or for a job whose descriptor sets flag 3, the ring's tile
   generator offers one tile per STEP write; a STEP written while no tile waits is held as one
   credit. No top-level test exercises it yet (:doc:`known-issues`).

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
