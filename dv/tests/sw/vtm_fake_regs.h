/* vtm_fake_regs.h: C model of the register block of the Vantage-MIMO receive block, written from
 * the specification, chapters "Registers" and "Descriptors and rings" (offsets, access types,
 * refused writes, W1C, ring state machine, descriptor layout and validation). It logs every
 * access, answers PSLVERR where the register map says so, and records a violation for every
 * access that breaks a software rule of the map (reserved bits written 1, a doorbell over a
 * descriptor that is not ST_PENDING or has reserved words set). Jobs complete after a fixed number
 * of register reads (the model's notion of time), one after the other. The debug windows hold
 * values that a test sets directly (counters, trace entries, captured vector).
 */
#ifndef VTM_FAKE_REGS_H
#define VTM_FAKE_REGS_H

#include <stddef.h>
#include <stdint.h>

#define FAKE_LOG_MAX 4096
#define FAKE_RINGS 8
#define FAKE_MEM_BASE 0x1234000000ull
#define FAKE_MEM_BYTES 0x10000u

typedef struct {
  char op; /* 'R' or 'W' */
  uint32_t off;
  uint32_t val;
  int slverr;
} fake_access_t;

typedef struct {
  uint32_t base_lo, base_hi, size, prod, cons, enable, weight, state, err_code, err_lo, err_hi;
  uint32_t done_count;
  uint32_t bw_rate, bw_burst; /* BW_RATE (EN and RATE), BW_BURST */
  uint32_t bw_level;          /* BW_LEVEL while regulated (a test sets it) */
  uint32_t active;       /* jobs taken from the ring (at most 2 job contexts) */
  uint32_t ticks;        /* reads since the head job started */
  uint32_t abort_ticks;  /* reads since the abort write */
  int desc_err_at_cons;  /* inject: the descriptor read at CONS fails once */
} fake_ring_t;

typedef struct {
  /* configuration */
  uint32_t config, config2;
  unsigned num_rings;
  unsigned k_max, mod_max;
  uint32_t job_latency;   /* reads per job */
  uint32_t abort_latency; /* reads from the abort write to STOPPED */
  /* registers */
  uint32_t ctrl, axi_attr, irq_status, irq_enable, ring_done, ring_err;
  fake_ring_t ring[FAKE_RINGS];
  /* debug windows: counters, trace, capture (chapter "Registers") */
  unsigned num_qr, num_lanes, trace_depth;
  uint32_t cnt[88], cnt_run, cnt_ovf[3];
  uint32_t trc_en, trc_wrap, trc_filter, trc_count, trc_wptr, trc_wrapped, trc_dropped, trc_rptr;
  uint32_t trc_ent[2048][3];
  uint32_t cap_ring, cap_tag, cap_vec, cap_status, cap_params, cap_counts, cap_seq;
  uint32_t cap_r[16], cap_z[4], cap_llr[8], cap_surv[16][3];
  /* memory */
  uint8_t mem[FAKE_MEM_BYTES];
  /* log and rule violations */
  fake_access_t log[FAKE_LOG_MAX];
  unsigned nlog;
  unsigned violations;
  char last_violation[200];
} fake_t;

/* cfg: 0 macro-cell, 1 test-chip */
void fake_init(fake_t *f, int cfg);
int fake_reg_read(void *ctx, uint32_t off, uint32_t *val);
int fake_reg_write(void *ctx, uint32_t off, uint32_t val);
int fake_mem_write(void *ctx, uint64_t addr, const void *data, size_t n);
int fake_mem_read(void *ctx, uint64_t addr, void *data, size_t n);
uint32_t fake_mem_word(const fake_t *f, uint64_t addr);
void fake_mem_put_word(fake_t *f, uint64_t addr, uint32_t v);

#endif
