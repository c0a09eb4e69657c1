/* vtm_fake_regs.c: see vtm_fake_regs.h. Offsets and fields are typed in from the register map of
 * the specification; this file does not include the software header under test. */
#include "vtm_fake_regs.h"

#include <stdio.h>
#include <string.h>

/* Register map (chapter "Registers"). */
enum {
  O_ID = 0x000, O_VERSION = 0x004, O_CONFIG = 0x008, O_CONFIG2 = 0x00C, O_CTRL = 0x010,
  O_AXI_ATTR = 0x014, O_IRQ_STATUS = 0x020, O_IRQ_ENABLE = 0x024, O_RING_DONE = 0x028,
  O_RING_ERR = 0x02C, O_RING0 = 0x100, O_RSTRIDE = 0x40
};
enum {
  R_BASE_LO = 0x00, R_BASE_HI = 0x04, R_SIZE = 0x08, R_PROD = 0x0C, R_CONS = 0x10, R_CTRL = 0x14,
  R_STATE = 0x18, R_ERR_CODE = 0x1C, R_ERR_LO = 0x20, R_ERR_HI = 0x24, R_DONE = 0x28,
  R_BW_RATE = 0x2C, R_BW_BURST = 0x30, R_BW_LEVEL = 0x34
};
enum { S_IDLE = 0, S_RUNNING = 1, S_DRAINING = 2, S_ABORTING = 3, S_STOPPED = 4, S_HALTED = 5 };
enum { ST_OK = 1, ST_BAD_DESC = 2, ST_DESC_ERR = 3, ST_ABORTED = 6 };

static void violation(fake_t *f, const char *msg, uint32_t off, uint32_t val) {
  f->violations++;
  snprintf(f->last_violation, sizeof f->last_violation, "%s (offset 0x%03x value 0x%08x)", msg,
           (unsigned)off, (unsigned)val);
  printf("fake: rule violation: %s\n", f->last_violation);
}

void fake_init(fake_t *f, int cfg) {
  memset(f, 0, sizeof *f);
  if (cfg == 0) { /* macro-cell: QR 2, lanes 4, K 16, 256-QAM, rings 8, 16-byte beats, 2048 */
    f->config = 0x0B487042u;
    f->config2 = 128;
    f->num_rings = 8;
    f->k_max = 16;
    f->mod_max = 3;
    f->num_qr = 2;
    f->num_lanes = 4;
    f->trace_depth = 2048;
  } else { /* test-chip: QR 1, lane 1, K 4, 64-QAM, rings 2, 8-byte beats, 64 */
    f->config = 0x06324411u;
    f->config2 = 16;
    f->num_rings = 2;
    f->k_max = 4;
    f->mod_max = 2;
    f->num_qr = 1;
    f->num_lanes = 1;
    f->trace_depth = 64;
  }
  f->axi_attr = 0x00000303u;
  {
    unsigned r;
    for (r = 0; r < FAKE_RINGS; r++) f->ring[r].bw_burst = 64; /* BW_BURST reset value */
  }
  f->trc_filter = 0x00FF01FFu;
  f->job_latency = 2;
  f->abort_latency = 2;
}

static uint8_t *mem_at(fake_t *f, uint64_t addr, size_t n) {
  if (addr < FAKE_MEM_BASE || addr + n > FAKE_MEM_BASE + FAKE_MEM_BYTES) return NULL;
  return &f->mem[addr - FAKE_MEM_BASE];
}

uint32_t fake_mem_word(const fake_t *f, uint64_t addr) {
  const uint8_t *p;
  if (addr < FAKE_MEM_BASE || addr + 4 > FAKE_MEM_BASE + FAKE_MEM_BYTES) {
    printf("fake: read of 0x%llx outside the model's memory\n", (unsigned long long)addr);
    return 0xFFFFFFFFu; /* makes every descriptor check fail */
  }
  p = &f->mem[addr - FAKE_MEM_BASE];
  return (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) | ((uint32_t)p[3] << 24);
}

void fake_mem_put_word(fake_t *f, uint64_t addr, uint32_t v) {
  uint8_t *p = mem_at(f, addr, 4);
  if (!p) {
    printf("fake: write of 0x%llx outside the model's memory\n", (unsigned long long)addr);
    f->violations++;
    return;
  }
  p[0] = (uint8_t)v;
  p[1] = (uint8_t)(v >> 8);
  p[2] = (uint8_t)(v >> 16);
  p[3] = (uint8_t)(v >> 24);
}

int fake_mem_write(void *ctx, uint64_t addr, const void *data, size_t n) {
  fake_t *f = ctx;
  uint8_t *p = mem_at(f, addr, n);
  if (!p) return -1;
  memcpy(p, data, n);
  return 0;
}

int fake_mem_read(void *ctx, uint64_t addr, void *data, size_t n) {
  fake_t *f = ctx;
  uint8_t *p = mem_at(f, addr, n);
  if (!p) return -1;
  memcpy(data, p, n);
  return 0;
}

static uint64_t ring_base(const fake_ring_t *r) {
  return ((uint64_t)(r->base_hi & 0xFF) << 32) | (r->base_lo & 0xFFFFFFC0u);
}

static uint64_t desc_addr(const fake_ring_t *r, uint32_t idx) {
  return ring_base(r) + 64ull * idx;
}

static uint32_t wrap_inc(uint32_t i, uint32_t size) { return (i + 1 == size) ? 0 : i + 1; }

static uint32_t outstanding(const fake_ring_t *r) {
  return (r->prod >= r->cons) ? r->prod - r->cons : r->prod + r->size - r->cons;
}

/* Descriptor validation, chapter "Descriptors and rings", rules 1 to 9. */
static int desc_valid(const fake_t *f, uint64_t a) {
  uint32_t w0 = fake_mem_word(f, a + 0), w2 = fake_mem_word(f, a + 8);
  uint32_t w3 = fake_mem_word(f, a + 12), w4 = fake_mem_word(f, a + 16);
  uint32_t nt = w0 & 7, nr = (w0 >> 4) & 7, modu = (w0 >> 8) & 3, k = (w0 >> 16) & 31;
  uint32_t g = w2 & 0x1FFF, v = w3 & 0xFFFFF, clip = (w4 >> 16) & 0x7F;
  if (nt < 1 || nt > 4) return 0;
  if (nr < nt || nr > 4) return 0;
  if (modu > f->mod_max) return 0;
  if (k < 1 || k > f->k_max) return 0;
  if (g < 1 || g > 4096) return 0;
  if (v == 0 || clip == 0) return 0;
  if ((fake_mem_word(f, a + 20) | fake_mem_word(f, a + 24) | fake_mem_word(f, a + 36) |
       fake_mem_word(f, a + 40)) & 3)
    return 0;
  if (fake_mem_word(f, a + 48) | fake_mem_word(f, a + 52) | fake_mem_word(f, a + 60)) return 0;
  return 1;
}

static void halt(fake_t *f, unsigned r, uint32_t code, uint64_t addr) {
  fake_ring_t *g = &f->ring[r];
  g->state = S_HALTED;
  g->err_code = code;
  g->err_lo = (uint32_t)addr;
  g->err_hi = (uint32_t)(addr >> 32) & 0xFF;
  g->active = 0;
  f->ring_err |= 1u << r;
  f->irq_status |= 2u;
}

/* Job at CONS completes with the given code (status word, CONS, DONE_COUNT, interrupts). */
static void complete_head(fake_t *f, unsigned r, uint32_t code) {
  fake_ring_t *g = &f->ring[r];
  uint64_t a = desc_addr(g, g->cons);
  uint32_t flags = fake_mem_word(f, a + 4), tag = fake_mem_word(f, a + 44);
  if (flags & 2u) fake_mem_put_word(f, a + 56, code | ((tag & 0xFFFF) << 16));
  g->cons = wrap_inc(g->cons, g->size);
  g->done_count++;
  if (g->active) g->active--;
  if (code == ST_OK && (flags & 1u)) {
    f->ring_done |= 1u << r;
    f->irq_status |= 1u;
  }
}

/* Take descriptors into the two job contexts while the ring runs. Returns 0 if the ring halted. */
static int fetch(fake_t *f, unsigned r) {
  fake_ring_t *g = &f->ring[r];
  while (g->state == S_RUNNING && g->active < 2 && g->active < outstanding(g)) {
    uint32_t idx = (g->cons + g->active) % g->size;
    uint64_t a = desc_addr(g, idx);
    if (g->active == 0 && g->desc_err_at_cons) {
      g->desc_err_at_cons = 0;
      halt(f, r, ST_DESC_ERR, a);
      return 0;
    }
    if (!desc_valid(f, a)) {
      if (g->active == 0) {
        halt(f, r, ST_BAD_DESC, a);
        return 0;
      }
      break; /* reported when it reaches the head */
    }
    g->active++;
  }
  return 1;
}

/* Time advances by one register read. */
static void tick(fake_t *f) {
  unsigned r;
  for (r = 0; r < f->num_rings; r++) {
    fake_ring_t *g = &f->ring[r];
    if (g->state == S_ABORTING) {
      if (++g->abort_ticks >= f->abort_latency) {
        while (g->active) complete_head(f, r, ST_ABORTED);
        g->state = S_STOPPED;
        g->err_code = ST_ABORTED;
        f->ring_err |= 1u << r;
        f->irq_status |= 2u;
      }
      continue;
    }
    if (g->state != S_RUNNING && g->state != S_DRAINING) continue;
    if (g->active == 0) continue;
    if (++g->ticks >= f->job_latency) {
      g->ticks = 0;
      complete_head(f, r, ST_OK);
      if (g->state == S_RUNNING) fetch(f, r);
      if (g->state == S_DRAINING && g->active == 0) g->state = S_STOPPED;
    }
  }
}

static void log_access(fake_t *f, char op, uint32_t off, uint32_t val, int err) {
  if (f->nlog < FAKE_LOG_MAX) {
    fake_access_t a = {op, off, val, err};
    f->log[f->nlog++] = a;
  }
}

static int ring_of(const fake_t *f, uint32_t off, unsigned *r, uint32_t *reg) {
  if (off < O_RING0 || off >= O_RING0 + FAKE_RINGS * O_RSTRIDE) return 0;
  *r = (off - O_RING0) / O_RSTRIDE;
  *reg = (off - O_RING0) % O_RSTRIDE;
  return *r < f->num_rings && *reg <= R_BW_LEVEL;
}

static int configurable(const fake_ring_t *g) {
  return g->state == S_IDLE || g->state == S_STOPPED || g->state == S_HALTED;
}


/* ---- Debug windows ------------------------------------------------------------------------ */
enum {
  O_CNT_CTRL = 0x400, O_CNT_OVF0 = 0x410, O_CNT0 = 0x500, O_TRC_CTRL = 0x800,
  O_TRC_FILTER = 0x804, O_TRC_STATUS = 0x808, O_TRC_WPTR = 0x80C, O_TRC_COUNT = 0x810,
  O_TRC_DROPPED = 0x814, O_TRC_RPTR = 0x818, O_TRC_DATA0 = 0x820, O_CAP_CTRL = 0xC00,
  O_CAP_STATUS = 0xC04, O_CAP_RING = 0xC08, O_CAP_TAG = 0xC0C, O_CAP_VEC = 0xC10,
  O_CAP_PARAMS = 0xC14, O_CAP_COUNTS = 0xC18, O_CAP_SEQ = 0xC1C
};

/* Counter index built: 0..14, engine e < num_qr at 16 + 16e + 0..10, lane l at 48 + 8l + 0..7,
 * ring r < num_rings at 80 + r. */
static int cnt_mapped(const fake_t *f, uint32_t i) {
  if (i < 16) return i <= 14;
  if (i < 48) return (i - 16) / 16 < f->num_qr && (i - 16) % 16 < 11;
  if (i < 80) return (i - 48) / 8 < f->num_lanes;
  if (i < 88) return i - 80 < f->num_rings;
  return 0;
}

/* Returns 1 if off is a debug register (then *v, *err are set). */
static int dbg_read(fake_t *f, uint32_t off, uint32_t *v, int *err) {
  if (off < 0x400) return 0;
  *v = 0;
  *err = 0;
  if (off >= O_CNT0 && off < O_CNT0 + 4 * 88 && cnt_mapped(f, (off - O_CNT0) / 4)) {
    *v = f->cnt[(off - O_CNT0) / 4];
  } else if (off == O_CNT_CTRL) {
    *v = f->cnt_run;
  } else if (off >= O_CNT_OVF0 && off < O_CNT_OVF0 + 12) {
    *v = f->cnt_ovf[(off - O_CNT_OVF0) / 4];
  } else if (off == O_TRC_CTRL) {
    *v = f->trc_en | (f->trc_wrap << 1);
  } else if (off == O_TRC_FILTER) {
    *v = f->trc_filter;
  } else if (off == O_TRC_STATUS) {
    *v = (f->trc_count == f->trace_depth ? 1u : 0u) | (f->trc_wrapped << 1);
  } else if (off == O_TRC_WPTR) {
    *v = f->trc_wptr;
  } else if (off == O_TRC_COUNT) {
    *v = f->trc_count;
  } else if (off == O_TRC_DROPPED) {
    *v = f->trc_dropped;
  } else if (off == O_TRC_RPTR) {
    *v = f->trc_rptr;
  } else if (off >= O_TRC_DATA0 && off < O_TRC_DATA0 + 12) {
    *v = f->trc_ent[f->trc_rptr][(off - O_TRC_DATA0) / 4];
    if (off == O_TRC_DATA0 + 8) f->trc_rptr = (f->trc_rptr + 1) % f->trace_depth;
  } else if (off == O_CAP_CTRL) {
    *v = 0;
  } else if (off == O_CAP_STATUS) {
    *v = f->cap_status;
  } else if (off == O_CAP_RING) {
    *v = f->cap_ring;
  } else if (off == O_CAP_TAG) {
    *v = f->cap_tag;
  } else if (off == O_CAP_VEC) {
    *v = f->cap_vec;
  } else if (off == O_CAP_PARAMS) {
    *v = f->cap_params;
  } else if (off == O_CAP_COUNTS) {
    *v = f->cap_counts;
  } else if (off == O_CAP_SEQ) {
    *v = f->cap_seq;
  } else if (off >= 0xC40 && off < 0xC80) {
    *v = f->cap_r[(off - 0xC40) / 4];
  } else if (off >= 0xC80 && off < 0xC90) {
    *v = f->cap_z[(off - 0xC80) / 4];
  } else if (off >= 0xCC0 && off < 0xCE0) {
    *v = f->cap_llr[(off - 0xCC0) / 4];
  } else if (off >= 0xD00 && off < 0xE00 && (off - 0xD00) / 16 < f->k_max &&
             (off & 0xC) != 0xC) {
    *v = f->cap_surv[(off - 0xD00) / 16][(off & 0xC) / 4];
  } else {
    *err = 1;
  }
  return 1;
}

static int dbg_write(fake_t *f, uint32_t off, uint32_t v, int *err) {
  if (off < 0x400) return 0;
  *err = 0;
  if (off >= O_CNT0 && off < O_CNT0 + 4 * 88 && cnt_mapped(f, (off - O_CNT0) / 4)) {
    f->cnt[(off - O_CNT0) / 4] = v;
  } else if (off == O_CNT_CTRL) {
    if (v & ~3u) violation(f, "CNT_CTRL reserved bits", off, v);
    f->cnt_run = v & 1;
    if (v & 2) {
      memset(f->cnt, 0, sizeof f->cnt);
      memset(f->cnt_ovf, 0, sizeof f->cnt_ovf);
    }
  } else if (off >= O_CNT_OVF0 && off < O_CNT_OVF0 + 12) {
    f->cnt_ovf[(off - O_CNT_OVF0) / 4] &= ~v;
  } else if (off == O_TRC_CTRL) {
    if (v & ~7u) violation(f, "TRACE_CTRL reserved bits", off, v);
    f->trc_en = v & 1;
    f->trc_wrap = (v >> 1) & 1;
    if (v & 4) {
      f->trc_count = 0;
      f->trc_wptr = 0;
      f->trc_wrapped = 0;
      f->trc_dropped = 0;
      f->trc_rptr = 0;
    }
  } else if (off == O_TRC_FILTER) {
    if (v & 0xFF000000u) violation(f, "TRACE_FILTER reserved bits", off, v);
    f->trc_filter = v & 0x00FFFFFFu;
  } else if (off == O_TRC_RPTR) {
    if (v >= f->trace_depth) violation(f, "TRACE_RPTR reserved bits", off, v);
    f->trc_rptr = v % f->trace_depth;
  } else if (off == O_CAP_CTRL) {
    if (v & ~3u) violation(f, "CAP_CTRL reserved bits", off, v);
    if (v & 2) f->cap_status &= ~3u;
    else if (v & 1) f->cap_status = 1;
  } else if (off == O_CAP_RING) {
    if (v & ~7u) violation(f, "CAP_RING reserved bits", off, v);
    f->cap_ring = v & 7;
  } else if (off == O_CAP_TAG) {
    if (v & ~0xFFFFu) violation(f, "CAP_TAG reserved bits", off, v);
    f->cap_tag = v & 0xFFFF;
  } else if (off == O_CAP_VEC) {
    if (v & ~0xFFFFFu) violation(f, "CAP_VEC reserved bits", off, v);
    f->cap_vec = v & 0xFFFFF;
  } else {
    *err = 1; /* read-only or not mapped */
  }
  return 1;
}

int fake_reg_read(void *ctx, uint32_t off, uint32_t *val) {
  fake_t *f = ctx;
  unsigned r;
  uint32_t reg, v = 0;
  int err = 0;
  if (off & 3) {
    err = 1;
  } else if (dbg_read(f, off, &v, &err)) {
    /* debug window */
  } else if (ring_of(f, off, &r, &reg)) {
    fake_ring_t *g = &f->ring[r];
    switch (reg) {
      case R_BASE_LO: v = g->base_lo & 0xFFFFFFC0u; break;
      case R_BASE_HI: v = g->base_hi; break;
      case R_SIZE: v = g->size; break;
      case R_PROD: v = g->prod; break;
      case R_CONS: v = g->cons; break;
      case R_CTRL: v = g->enable | (g->weight << 8); break;
      case R_STATE: v = g->state; break;
      case R_ERR_CODE: v = g->err_code; break;
      case R_ERR_LO: v = g->err_lo; break;
      case R_ERR_HI: v = g->err_hi; break;
      case R_DONE: v = g->done_count; break;
      case R_BW_RATE: v = g->bw_rate; break;
      case R_BW_BURST: v = g->bw_burst; break;
      /* Regulation off holds the bucket full. */
      case R_BW_LEVEL: v = (g->bw_rate >> 31) ? g->bw_level : g->bw_burst << 16; break;
      default: err = 1; break;
    }
  } else {
    switch (off) {
      case O_ID: v = 0x56544D31u; break;
      case O_VERSION: v = 0x00010000u; break;
      case O_CONFIG: v = f->config; break;
      case O_CONFIG2: v = f->config2; break;
      case O_CTRL: v = f->ctrl; break;
      case O_AXI_ATTR: v = f->axi_attr; break;
      case O_IRQ_STATUS: v = f->irq_status; break;
      case O_IRQ_ENABLE: v = f->irq_enable; break;
      case O_RING_DONE: v = f->ring_done; break;
      case O_RING_ERR: v = f->ring_err; break;
      default: err = 1; break; /* unmapped */
    }
  }
  if (err) v = 0;
  log_access(f, 'R', off, v, err);
  *val = v;
  tick(f);
  return err;
}

/* Doorbell rule: every descriptor made visible by a PROD write is ST_PENDING with reserved words
 * zero and no reserved bit set in the words with named fields. */
static void check_new_descs(fake_t *f, fake_ring_t *g, uint32_t from, uint32_t to) {
  uint32_t i;
  for (i = from; i != to; i = wrap_inc(i, g->size)) {
    uint64_t a = desc_addr(g, i);
    static const struct {
      unsigned word;
      uint32_t legal;
    } fields[] = {{0, 0x001F0377u}, {1, 0xFu}, {2, 0x1FFFu}, {3, 0xFFFFFu}, {4, 0x7FFFFFu},
                  {8, 0xFFFFFFu}};
    unsigned k;
    if (fake_mem_word(f, a + 56) != 0) violation(f, "doorbell over a descriptor not PENDING", i, 0);
    for (k = 0; k < sizeof fields / sizeof fields[0]; k++) {
      if (fake_mem_word(f, a + 4 * fields[k].word) & ~fields[k].legal)
        violation(f, "descriptor reserved bits set", i, fields[k].word);
    }
  }
}

static int ring_write(fake_t *f, unsigned r, uint32_t reg, uint32_t v, uint32_t off) {
  fake_ring_t *g = &f->ring[r];
  switch (reg) {
    case R_BASE_LO:
      if (!configurable(g)) return 1;
      if (v & 0x3Fu) violation(f, "BASE_LO bits 5:0 written 1", off, v);
      g->base_lo = v & 0xFFFFFFC0u;
      return 0;
    case R_BASE_HI:
      if (!configurable(g)) return 1;
      if (v & ~0xFFu) violation(f, "BASE_HI reserved bits", off, v);
      g->base_hi = v & 0xFF;
      return 0;
    case R_SIZE:
      if (v & ~0xFFFFu) violation(f, "SIZE reserved bits", off, v);
      if (!configurable(g) || (v & 0xFFFF) < 2) return 1;
      g->size = v & 0xFFFF;
      g->prod = 0;
      g->cons = 0;
      return 0;
    case R_PROD: {
      uint32_t old = g->prod;
      if (v & ~0xFFFFu) violation(f, "PROD reserved bits", off, v);
      if ((v & 0xFFFF) >= g->size) return 1;
      g->prod = v & 0xFFFF;
      check_new_descs(f, g, old, g->prod);
      g->ticks = (g->active == 0) ? 0 : g->ticks;
      fetch(f, r);
      return 0;
    }
    case R_CTRL: {
      uint32_t en = v & 1, drain = (v >> 1) & 1, abrt = (v >> 2) & 1;
      if (v & ~0xF1Fu) violation(f, "ring CTRL reserved bits", off, v);
      if (v & 0x18u) violation(f, "ring CTRL single-step bits written (not built)", off, v);
      if (en && g->size < 2) return 1;
      g->weight = (v >> 8) & 0xF;
      g->enable = en;
      switch (g->state) {
        case S_IDLE:
        case S_STOPPED:
        case S_HALTED:
          /* Only ENABLE = 1 with DRAIN and ABORT 0 starts the ring (a STEP is flagged above). */
          if (en && !drain && !abrt) {
            g->state = S_RUNNING;
            g->active = 0;
            g->ticks = 0;
            fetch(f, r);
          }
          break;
        case S_RUNNING:
        case S_DRAINING:
          if (abrt) {
            g->state = S_ABORTING;
            g->abort_ticks = 0;
          } else if (g->state == S_RUNNING && (drain || !en)) {
            g->state = (g->active == 0) ? S_STOPPED : S_DRAINING;
          }
          break;
        default: break;
      }
      return 0;
    }
    case R_BW_RATE:
      if (v & 0x7FFE0000u) violation(f, "BW_RATE reserved bits", off, v);
      if ((v & 0x1FFFFu) > 0x10000u) return 1;
      g->bw_rate = v & 0x8001FFFFu;
      return 0;
    case R_BW_BURST:
      if (v & ~0xFFFFu) violation(f, "BW_BURST reserved bits", off, v);
      if ((v & 0xFFFFu) < 64u) return 1;
      g->bw_burst = v & 0xFFFFu;
      return 0;
    default: return 1; /* read-only */
  }
}

int fake_reg_write(void *ctx, uint32_t off, uint32_t v) {
  fake_t *f = ctx;
  unsigned r;
  uint32_t reg;
  int err = 0;
  if (off & 3) {
    err = 1;
  } else if (dbg_write(f, off, v, &err)) {
    /* debug window */
  } else if (ring_of(f, off, &r, &reg)) {
    err = ring_write(f, r, reg, v, off);
  } else {
    switch (off) {
      case O_CTRL:
        if (v & ~3u) violation(f, "CTRL reserved bits", off, v);
        f->ctrl = v & 3;
        break;
      case O_AXI_ATTR:
        if (v & ~0x7F7Fu || (v & 0x80u)) violation(f, "AXI_ATTR reserved bits", off, v);
        f->axi_attr = v & 0x7F7Fu;
        break;
      case O_IRQ_STATUS:
        if (v & ~0xFu) violation(f, "IRQ_STATUS reserved bits", off, v);
        f->irq_status &= ~v;
        break;
      case O_IRQ_ENABLE:
        if (v & ~0xFu) violation(f, "IRQ_ENABLE reserved bits", off, v);
        f->irq_enable = v & 0xF;
        break;
      case O_RING_DONE: f->ring_done &= ~v; break;
      case O_RING_ERR: f->ring_err &= ~v; break;
      default: err = 1; break; /* read-only, unmapped */
    }
  }
  log_access(f, 'W', off, v, err);
  return err;
}
