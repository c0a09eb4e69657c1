Descriptors and rings
=====================

Descriptor layout
-----------------

A descriptor is 64 bytes: sixteen 32-bit words, little endian, at ring base + 64 * index. Word w
is at byte offset 4 * w. Bits not named below are reserved: software writes them 0 and the block
ignores them. Words 12, 13 and 15 are reserved as a whole and are checked (see validation).

====  ============  =======  ==========================================  =====================
Word  Name          Bits     Field                                       Legal values
====  ============  =======  ==========================================  =====================
0     SIZES         2:0      NT, spatial layers                          1 .. 4
0                   6:4      NR, receive antennas                        NT .. 4
0                   9:8      constellation, ``vtm_mod_e``: 0 QPSK,       0 .. MOD_MAX
                             1 16-QAM, 2 64-QAM, 3 256-QAM
0                   20:16    K, paths kept per level                     1 .. K_MAX
1     FLAGS         0        interrupt on done                           0, 1
1                   1        status write-back                           0, 1
1                   2        capture: the job's vectors may be captured  0, 1
1                   3        single-step: each tile of this job waits    0, 1
                             for a STEP write to the ring's CTRL
2     GROUP         12:0     G, subcarriers (vectors) per H              1 .. 4096
3     COUNT         19:0     V, vectors in the job                       1 .. 2^20-1
4     LLR           15:0     LLR scale, unsigned Q8.8                    0 .. 65535
4                   22:16    LLR clip magnitude                          1 .. 127
5     H_BASE        31:0     H base address bits 31:0                    multiple of 4
6     Y_BASE        31:0     y base address bits 31:0                    multiple of 4
7     LLR_BASE      31:0     LLR base address bits 31:0                  any
8     BASE_HI       7:0      H base address bits 39:32                   any
8                   15:8     y base address bits 39:32                   any
8                   23:16    LLR base address bits 39:32                 any
9     H_STRIDE      31:0     bytes from one group's H to the next        multiple of 4
10    Y_STRIDE      31:0     bytes from one y vector to the next         multiple of 4
11    JOB_TAG       31:0     software tag; bits 15:0 return in the       any
                             status word
12    RSVD_APRIORI  31:0     reserved: a priori LLR base (next release)  0
13    RSVD_PREPROC  31:0     reserved (next release): bit 0 COL_ORDER,   0
                             proposed, column ordering (``spec/qr``,
                             "Column ordering (next release)"); bits
                             31:1 MMSE; as built, all 32 bits must be 0
14    STATUS        31:0     status word, written by the block           software writes 0
15    RSVD_15       31:0     reserved                                    0
====  ============  =======  ==========================================  =====================

MOD_MAX and K_MAX are those of the configuration (CONFIG register). The block never modifies a
descriptor except for word 14, and that only when flag 1 is set.

Strides may be 0 (all groups share one H, or all vectors read one y), and a Y_STRIDE below
NR * 4 makes vectors overlap; both are legal. Addresses are computed modulo 2^40; the block does
not check that a buffer stays inside the address space.

Status word (word 14)
   [3:0] ``vtm_status_e``; [15:4] 0; [31:16] JOB_TAG bits 15:0. Software writes ST_PENDING (0)
   before the doorbell. The block writes the word once, when the job completes, if flag 1 is set.

Validation
----------

The job manager checks every descriptor when it arrives. The job is not started, its status is
ST_BAD_DESC and the ring halts when any of the following holds:

1. NT is not in 1 .. NT_MAX (4);
2. NR is below NT or above NR_MAX (4);
3. the constellation is above MOD_MAX of the configuration;
4. K is 0 or above K_MAX of the configuration;
5. G is 0 or above 4096;
6. the vector count V is 0;
7. the LLR clip is 0;
8. H_BASE, Y_BASE, H_STRIDE or Y_STRIDE is not a multiple of 4;
9. word 12, 13 or 15 is not zero.

Every G from 1 to 4096 is legal. A group of more than Y_PER_TILE (4) subcarriers is one TILE_H
tile (H and its first four y vectors, through the QR engine) and TILE_Y tiles of up to four y
vectors (through the rotation replay of the same engine); see :doc:`units/vtm_job_mgr`.

A descriptor read that returns SLVERR or DECERR on any beat gives ST_DESC_ERR; the descriptor's
content is then not used at all.

Status codes
------------

====  ===========  ======================================================================
Code  Name         Meaning and effect
====  ===========  ======================================================================
0     ST_PENDING   Written by software before the doorbell; never written by the block.
1     ST_OK        Every LLR of the job was written and answered with OKAY. Status written
                   back if flag 1; CONS and DONE_COUNT advance; RING_DONE bit and
                   IRQ_STATUS.JOB_DONE set if flag 0.
2     ST_BAD_DESC  The descriptor failed validation. The job is not started, nothing is
                   written to memory, CONS stays at the descriptor, DONE_COUNT does not
                   change. The ring halts with ERR_CODE 2 and ERR_ADDR = descriptor address;
                   RING_ERR bit and IRQ_STATUS.JOB_ERR set.
3     ST_DESC_ERR  The descriptor read returned SLVERR or DECERR. Same effect as
                   ST_BAD_DESC, with ERR_CODE 3.
4     ST_RD_ERR    An H or y read of the job returned SLVERR or DECERR. The job is killed;
                   when nothing of it is in flight, its status is written back if flag 1,
                   CONS and DONE_COUNT advance past it, the ring halts with ERR_CODE 4 and
                   ERR_ADDR = address of the first failing read burst to return its last
                   beat; RING_ERR bit and IRQ_STATUS.JOB_ERR set. The job's LLR area is
                   partly written and its content is undefined.
5     ST_WR_ERR    An LLR write of the job returned SLVERR or DECERR. Same effect as
                   ST_RD_ERR with ERR_CODE 5 and the AWADDR of the first failing burst in
                   issue order. If the status write-back of a job fails while the ring is
                   not ABORTING, the ring halts with ERR_CODE 5 and ERR_ADDR = status word
                   address; the job has already been counted.
6     ST_ABORTED   The job was active when software aborted the ring. Status written back
                   if flag 1; CONS and DONE_COUNT advance past it. When the abort completes,
                   ERR_CODE is 6, RING_ERR bit and IRQ_STATUS.JOB_ERR are set. The job's LLR
                   area is partly written and its content is undefined.
7-15  (none)       Reserved; never written.
====  ===========  ======================================================================

Rules common to errors:

- Jobs of the ring before the failing one complete normally, in ring order, first. After a
  descriptor error this includes the job still being split into tiles: its remaining tiles are
  dispatched and it completes normally; the ring halts when nothing of it is in flight.
- The second job context of the ring may already hold the next job when the failing job fails.
  That job is killed as well, but it is not reported: no status write, CONS stops at it, and it
  runs again from the start when the ring is re-enabled (its LLR area may be partly written until
  then). This holds when the failing job is the older of the two; when the younger job fails,
  the older one completes normally. Descriptors after the failing one are not fetched; one that
  was already fetched is discarded and stays in the ring.
- Only the first error of a job is reported; later errors of the same job, and errors of a ring
  that is ABORTING, a failed status write included, do not change ERR_CODE or ERR_ADDR.
- Other rings are not affected.

Rings
-----

A ring is SIZE descriptors (2 .. 65535) at a 64-byte aligned base address (:doc:`registers`).
Software owns entries CONS .. PROD-1 until the block completes them; the block reads each
descriptor once per run and writes only its status word. Descriptor fetches of a ring are issued
in ring order, at most two jobs per ring are active (one per job context), and jobs complete in
ring order. While its jobs run, a RUNNING ring prefetches the next descriptor into its
one-descriptor buffer, where it is validated; it starts as a job when a job context and the
ring's tile generator are free (the generator splits one job at a time).

"Active job" below means a job whose descriptor has been fetched and accepted into a job context
of the ring and that has not completed.

Ring state machine
------------------

States (``vtm_ring_state_e``): IDLE (0), RUNNING (1), DRAINING (2), ABORTING (3), STOPPED (4),
HALTED (5). "CTRL write" means an APB write of the ring's CTRL register with the fields named.
Rows are in priority order within a state: the first row whose condition holds applies.

========  ==========================================  ==========  ===============================
From      Condition                                   To          Action
========  ==========================================  ==========  ===============================
any       ``rst_ni`` asserted                         IDLE        all ring registers to reset
                                                                  values
IDLE      CTRL write, ENABLE = 1, SIZE below 2        IDLE        write refused (PSLVERR)
IDLE      CTRL write, ENABLE = 1, DRAIN = 0,          RUNNING     fetch pointer = CONS
          ABORT = 0, STEP = 0
IDLE      any other CTRL write (ENABLE = 0, or        IDLE        WEIGHT stored; DRAIN and ABORT
          DRAIN, ABORT or STEP = 1)                               have no effect
RUNNING   a descriptor error (validation or           RUNNING     the descriptor is not started;
          descriptor read)                                        fetch no more descriptors; the
                                                                  ring's active jobs continue
                                                                  and complete normally
RUNNING   an error of an active job (H or y read,     RUNNING     kill the job (and the ring's
          LLR write)                                              later active job); fetch no
                                                                  more descriptors
RUNNING   a failed status write                       RUNNING     the job is counted; kill the
                                                                  ring's later active job; fetch
                                                                  no more descriptors
RUNNING   error pending and nothing of the ring in    HALTED      ERR_CODE, ERR_ADDR; RING_ERR,
          flight (no active job, no outstanding                   JOB_ERR
          read or write of the ring)
RUNNING   CTRL write, ABORT = 1, no error pending     ABORTING    set the kill mask bits of the
                                                                  ring's active contexts; fetch
                                                                  no more descriptors
RUNNING   CTRL write, DRAIN = 1 or ENABLE = 0, no     DRAINING    fetch no more descriptors
          error pending
RUNNING   PROD differs from the fetch pointer and     RUNNING     fetch the descriptor at the
          the ring's descriptor buffer is empty                   fetch pointer; advance it
DRAINING  error pending and nothing in flight         HALTED      as from RUNNING
DRAINING  CTRL write, ABORT = 1, no error pending     ABORTING    as from RUNNING
DRAINING  no active job and no descriptor fetch       STOPPED     none
          outstanding
DRAINING  CTRL write, ENABLE = 1 or DRAIN = 1         DRAINING    no effect
ABORTING  every dispatched vector of the killed       STOPPED     each active job completes with
          contexts retired, no AXI read of the                    ST_ABORTED in ring order;
          ring outstanding, status writes answered                ERR_CODE = ST_ABORTED;
                                                                  RING_ERR, JOB_ERR
ABORTING  any CTRL write                              ABORTING    WEIGHT stored; no other effect
STOPPED   CTRL write, ENABLE = 1, DRAIN = 0,          RUNNING     fetch pointer = CONS
          ABORT = 0, STEP = 0
STOPPED   any other CTRL write (ENABLE = 0, or        STOPPED     WEIGHT stored; DRAIN and ABORT
          DRAIN, ABORT or STEP = 1)                               have no effect
HALTED    CTRL write, ENABLE = 1, DRAIN = 0,          RUNNING     fetch pointer = CONS
          ABORT = 0, STEP = 0
HALTED    any other CTRL write (ENABLE = 0, or        HALTED      WEIGHT stored; DRAIN and ABORT
          DRAIN, ABORT or STEP = 1)                               have no effect
========  ==========================================  ==========  ===============================

Notes on the table:

- In every state a CTRL write stores WEIGHT and STEP_MODE unless the write is refused.
- A CTRL write with DRAIN, ABORT or STEP = 1 does not start the ring, whatever ENABLE holds: such
  a write sent to a RUNNING or DRAINING ring that reaches HALTED or STOPPED before the write
  arrives leaves the ring HALTED or STOPPED. Its STEP gives the step credit where single-step
  applies (:doc:`registers`, ring CTRL).
- A descriptor fetch that is outstanding when the ring enters ABORTING or DRAINING completes; its
  data is discarded and the descriptor stays in the ring (CONS does not pass it). The same holds
  for a descriptor already waiting in the ring's descriptor buffer.
- When the ring enters ABORTING with no active job, it reaches STOPPED as soon as its outstanding
  reads have completed, and JOB_ERR is raised.
- Reaching STOPPED through DRAINING raises no interrupt; the jobs completed during the drain
  raise their own.
- STATE reads RUNNING or DRAINING while an error is pending; a DRAIN, ABORT or ENABLE write in
  that interval has no effect on the outcome (the ring ends HALTED) other than storing WEIGHT.
- Writes of BASE_LO, BASE_HI and SIZE are refused while the ring is RUNNING, DRAINING or
  ABORTING. A write of SIZE in IDLE, STOPPED or HALTED sets PROD and CONS to 0.

Weighted round-robin
--------------------

Rings with an active job that has tiles left to dispatch request the dispatcher. The granted ring
keeps the grant for up to WEIGHT tiles (0 counts as 1) while it keeps requesting; then the
priority moves to the next ring in index order. A ring whose job in the tile generator is killed
(ABORTING, or an H or y read, LLR write or status write error) stops requesting at once. After a
descriptor error the ring keeps requesting until the job in its tile generator has dispatched
its last tile.
