/* vtm_driver.h: small driver for the Vantage-MIMO receive block.
 * The driver touches registers and memory only through callbacks that the caller supplies, so it
 * runs on a processor, in a simulation testbench or against a software model alike. It follows
 * the programming sequences of the specification, chapter "Registers".
 */
#ifndef VTM_DRIVER_H
#define VTM_DRIVER_H

#include <stddef.h>
#include <stdint.h>

#include "vtm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Return codes. */
enum {
  VTM_OK = 0,
  VTM_E_BUS = -1,      /* a register access answered PSLVERR, or a memory callback failed */
  VTM_E_ARG = -2,      /* an argument is out of range */
  VTM_E_STATE = -3,    /* the ring is not in a state that allows the operation */
  VTM_E_FULL = -4,     /* the ring has SIZE-1 descriptors outstanding */
  VTM_E_TIMEOUT = -5,  /* the poll limit was reached */
  VTM_E_ID = -6,       /* the ID register does not hold the block's value */
  VTM_E_HALTED = -7    /* the ring halted or stopped before the awaited jobs completed */
};

/* Callbacks. Each returns 0 on success and non-zero on failure (for registers: PSLVERR). */
typedef struct {
  int (*reg_read)(void *ctx, uint32_t offset, uint32_t *value);
  int (*reg_write)(void *ctx, uint32_t offset, uint32_t value);
  /* Write nbytes at a 40-bit bus address; must be visible to the block's reads on return. */
  int (*mem_write)(void *ctx, uint64_t addr, const void *data, size_t nbytes);
  /* Read nbytes at a 40-bit bus address; optional (NULL): only vtm_job_status() needs it. */
  int (*mem_read)(void *ctx, uint64_t addr, void *data, size_t nbytes);
  void *ctx;
} vtm_ops_t;

/* A job, in the fields of the descriptor (chapter "Descriptors and rings"). */
typedef struct {
  unsigned nt;          /* 1..4 */
  unsigned nr;          /* nt..4 */
  unsigned modu;        /* VTM_MOD_* */
  unsigned k;           /* 1..K_MAX */
  unsigned g;           /* subcarriers per H, 1..4096 (above 4: TILE_Y tiles, replay) */
  uint32_t count;       /* vectors, 1..2^20-1 */
  uint32_t llr_scale;   /* unsigned Q8.8 */
  uint32_t llr_clip;    /* 1..127 */
  uint32_t flags;       /* VTM_FLAG_* */
  uint64_t h_base;      /* multiple of 4 */
  uint64_t y_base;      /* multiple of 4 */
  uint64_t llr_base;    /* any byte address */
  uint32_t h_stride;    /* multiple of 4 */
  uint32_t y_stride;    /* multiple of 4 */
  uint32_t job_tag;
} vtm_job_t;

/* Per-ring software state. */
typedef struct {
  uint64_t base;        /* ring base address, 64-byte aligned */
  uint32_t size;        /* descriptors */
  uint32_t prod;        /* shadow of PROD: the next entry software fills */
  uint32_t weight;      /* CTRL.WEIGHT */
  uint32_t enable;      /* CTRL.ENABLE as last written */
  uint32_t done_base;   /* DONE_COUNT when the ring was set up */
  uint32_t submitted;   /* jobs submitted since set-up (doorbell written) */
  uint32_t queued;      /* descriptors written, doorbell not yet written */
} vtm_ring_t;

#define VTM_DRV_RINGS_MAX 8u

typedef struct {
  vtm_ops_t ops;
  uint32_t config;      /* CONFIG register */
  uint32_t config2;     /* CONFIG2 register */
  unsigned num_rings;
  unsigned num_qr;
  unsigned num_lanes;
  unsigned k_max;
  unsigned mod_max;
  uint32_t ctrl;        /* CTRL as last written (LLR_INV, CG_DIS) */
  uint32_t irq_pending_done;  /* ring bits seen by vtm_irq_service and not yet consumed */
  uint32_t irq_pending_err;
  vtm_ring_t ring[VTM_DRV_RINGS_MAX];
} vtm_dev_t;

/* Snapshot of a ring's registers. */
typedef struct {
  uint32_t state;       /* VTM_RING_* */
  uint32_t cons;
  uint32_t err_code;    /* VTM_ST_* */
  uint64_t err_addr;
  uint32_t done_count;
} vtm_ring_status_t;

/* Reads ID, VERSION major, CONFIG and CONFIG2. */
int vtm_init(vtm_dev_t *dev, const vtm_ops_t *ops);
/* CTRL.LLR_INV; applies to jobs that start after the write. CTRL.CG_DIS keeps its value. */
int vtm_set_llr_invert(vtm_dev_t *dev, int invert);
/* CTRL.CG_DIS = !enable: coarse clock gating on (the reset state) or off. LLR_INV keeps its
 * value. Gating changes no result and no cycle count, only power and the GATED counters. */
int vtm_set_clock_gating(vtm_dev_t *dev, int enable);
/* AXI_ATTR; call only while no ring is active. */
int vtm_set_axi_attr(vtm_dev_t *dev, unsigned arcache, unsigned arprot, unsigned awcache,
                     unsigned awprot);
/* IRQ_ENABLE. */
int vtm_irq_enable(vtm_dev_t *dev, uint32_t mask);

/* Encodes a job into the sixteen descriptor words (status word ST_PENDING). Checks the job
 * against the validation rules for this configuration; returns VTM_E_ARG if the block would
 * reject it. */
int vtm_desc_encode(const vtm_dev_t *dev, const vtm_job_t *job, uint32_t words[VTM_DESC_WORDS]);

/* Ring set-up: ring configurable (IDLE, STOPPED, HALTED); writes BASE_LO, BASE_HI, SIZE (PROD and
 * CONS become 0), then CTRL with the weight and ENABLE = 1. */
int vtm_ring_setup(vtm_dev_t *dev, unsigned ring, uint64_t base, uint32_t size, unsigned weight);
/* Writes one descriptor at the next free entry; the doorbell is not rung. Reads CONS to check
 * that the ring is not full. */
int vtm_ring_queue(vtm_dev_t *dev, unsigned ring, const vtm_job_t *job);
/* Writes PROD for every descriptor queued since the last doorbell. */
int vtm_ring_doorbell(vtm_dev_t *dev, unsigned ring);
/* vtm_ring_queue then vtm_ring_doorbell. */
int vtm_submit(vtm_dev_t *dev, unsigned ring, const vtm_job_t *job);

/* Reads STATE, CONS, ERR_CODE, ERR_ADDR_LO/HI and DONE_COUNT. */
int vtm_ring_status(vtm_dev_t *dev, unsigned ring, vtm_ring_status_t *st);
/* Reads the status word (descriptor word 14) of ring entry idx through mem_read. */
int vtm_job_status(vtm_dev_t *dev, unsigned ring, uint32_t idx, uint32_t *status_word);

/* Waits until every submitted job of the ring has completed, by polling DONE_COUNT and STATE.
 * Returns VTM_OK, VTM_E_HALTED (ring HALTED or STOPPED first) or VTM_E_TIMEOUT. */
int vtm_wait_poll(vtm_dev_t *dev, unsigned ring, unsigned max_polls);
/* Interrupt service: reads and clears IRQ_STATUS, then reads and clears RING_DONE and RING_ERR;
 * returns the ring bits seen (and adds them to the device's pending bits). */
int vtm_irq_service(vtm_dev_t *dev, uint32_t *irq_status, uint32_t *ring_done,
                    uint32_t *ring_err);
/* Waits by interrupt status (IRQ_STATUS polled through vtm_irq_service) until the ring has
 * raised done or error and every submitted job has completed. */
int vtm_wait_irq(vtm_dev_t *dev, unsigned ring, unsigned max_polls);

/* Drain: CTRL.DRAIN, then STATE until STOPPED (VTM_OK) or HALTED (VTM_E_HALTED). */
int vtm_ring_drain(vtm_dev_t *dev, unsigned ring, unsigned max_polls);
/* Abort: CTRL.ABORT, then STATE until STOPPED; clears the ring's RING_ERR bit and
 * IRQ_STATUS.JOB_ERR. */
int vtm_ring_abort(vtm_dev_t *dev, unsigned ring, unsigned max_polls);
/* Restart a STOPPED or HALTED ring at CONS: CTRL with ENABLE = 1. */
int vtm_ring_restart(vtm_dev_t *dev, unsigned ring);

/* ---- Bandwidth regulation (chapter "Registers", ring registers BW_RATE, BW_BURST, BW_LEVEL) */
/* RATE for a share of the bus in tenths of a percent (0..1000): share * 65536 / 1000, rounded. */
uint32_t vtm_bw_rate_permille(unsigned permille);
/* Regulates the ring (any ring state): BW_BURST = burst beats (VTM_BW_BURST_MIN..65535), then
 * BW_RATE with EN = 1 and RATE = rate (0..VTM_BW_RATE_MAX); the bucket starts full. */
int vtm_ring_bw_set(vtm_dev_t *dev, unsigned ring, uint32_t rate, uint32_t burst);
/* Ends the ring's regulation: BW_RATE with EN = 0 (the bucket fills at once). */
int vtm_ring_bw_off(vtm_dev_t *dev, unsigned ring);
/* Reads BW_LEVEL: the token level, Q16.16 beats. */
int vtm_ring_bw_level(vtm_dev_t *dev, unsigned ring, uint32_t *level);

/* ---- Performance counters (chapter "Registers", section "Performance counters") ---------- */
/* CNT_CTRL: RUN = run; CLEAR = clear (all counters and overflow flags to 0 in one cycle). */
int vtm_cnt_ctrl(vtm_dev_t *dev, int run, int clear);
/* Counter idx (VTM_CNT_*, VTM_CNT_ENGINE(e, n), VTM_CNT_LANE(l, n), VTM_CNT_RING(r, n)); VTM_E_ARG
 * if it is not
 * built in this configuration. */
int vtm_cnt_read(vtm_dev_t *dev, unsigned idx, uint32_t *value);
/* Loads counter idx (preload). */
int vtm_cnt_write(vtm_dev_t *dev, unsigned idx, uint32_t value);
/* Consistent snapshot: CNT_CTRL.RUN = 0, then reads the n counters of idx[] into values[]. The
 * counters stay frozen; vtm_cnt_ctrl(dev, 1, clear) resumes. */
int vtm_cnt_snapshot(vtm_dev_t *dev, const unsigned *idx, unsigned n, uint32_t *values);
/* Overflow service: reads CNT_OVF0..2 into ovf[] and writes each non-zero value back, then
 * clears IRQ_STATUS.CNT_OVF. */
int vtm_cnt_ovf_service(vtm_dev_t *dev, uint32_t ovf[VTM_CNT_OVF_REGS]);
/* 1 if counter idx exists in this configuration. */
int vtm_cnt_built(const vtm_dev_t *dev, unsigned idx);

/* ---- Trace (section "Trace") -------------------------------------------------------------- */
typedef struct {
  uint32_t time;   /* TRACE_DATA0 */
  unsigned kind;   /* VTM_TRC_KIND_* */
  unsigned ring;
  unsigned engine;
  uint32_t tag;    /* job tag bits 15:0 */
  uint32_t arg;    /* TRACE_DATA2 [19:0] */
} vtm_trace_entry_t;

/* TRACE_FILTER = filter, then TRACE_CTRL with CLEAR, EN and WRAP = wrap. */
int vtm_trace_start(vtm_dev_t *dev, int wrap, uint32_t filter);
/* Read-out sequence: TRACE_CTRL.EN = 0 (WRAP kept), TRACE_STATUS, TRACE_COUNT, TRACE_WPTR,
 * TRACE_DROPPED, TRACE_RPTR = oldest entry, then DATA0..2 of up to max entries, oldest first.
 * *n = entries read; *dropped = TRACE_DROPPED (may be NULL). */
int vtm_trace_read(vtm_dev_t *dev, vtm_trace_entry_t *e, unsigned max, unsigned *n,
                   uint32_t *dropped);

/* ---- Capture (section "Capture") ---------------------------------------------------------- */
typedef struct {
  uint32_t status;       /* CAP_STATUS */
  uint32_t params;       /* CAP_PARAMS: NT [2:0], NR [6:4], constellation [9:8], K [20:16] */
  uint32_t counts;       /* CAP_COUNTS: dp_used [7:0], relaxed_fills [15:8] */
  uint32_t seq;          /* CAP_SEQ */
  uint32_t r[4][4];      /* CAP_R i j: [15:0] real, [31:16] imaginary */
  uint32_t z[4];         /* CAP_Z i */
  uint32_t llr[8];       /* CAP_LLR w: bytes 4w .. 4w+3 */
  uint32_t surv_ped[16]; /* survivor e PED; entries at and above K_MAX are not read (0) */
  uint32_t surv_sym[16][2];
} vtm_capture_t;

/* CAP_RING, CAP_TAG (bits 15:0), CAP_VEC, then CAP_CTRL.ARM. The job must have
 * VTM_FLAG_CAPTURE set. */
int vtm_capture_arm(vtm_dev_t *dev, unsigned ring, uint32_t tag, uint32_t vec);
/* Reads CAP_STATUS; VTM_E_STATE unless DONE is set; then every captured register. */
int vtm_capture_read(vtm_dev_t *dev, vtm_capture_t *c);

#ifdef __cplusplus
}
#endif

#endif /* VTM_DRIVER_H */
