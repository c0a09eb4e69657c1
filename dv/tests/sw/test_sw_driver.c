/* test_sw_driver.c: runs the software driver (sw/vtm_driver.c) against the C model of the
 * register block (vtm_fake_regs.c) and checks every register access, in order and with its
 * value, against sequences written from the specification's register map and programming
 * sequences (chapter "Registers"); descriptor words in memory against the descriptor layout
 * (chapter "Descriptors and rings"), computed here by hand. Offsets and values are literals typed
 * from the specification, not taken from the software header. Prints TEST PASSED or TEST FAILED.
 */
#include <stdio.h>
#include <string.h>

#include "vtm_driver.h"
#include "vtm_fake_regs.h"

typedef struct {
  char op;
  uint32_t off;
  uint32_t val;
} exp_t;

static int failures;
static fake_t fk;
static vtm_dev_t dev;

#define CHECK(cond, ...)                      \
  do {                                        \
    if (!(cond)) {                            \
      failures++;                             \
      printf("FAIL line %d: ", __LINE__);     \
      printf(__VA_ARGS__);                    \
      printf("\n");                           \
    }                                         \
  } while (0)

/* Compares the accesses logged since `from` with `e`; returns the number of mismatches. */
static int seq_mismatch(const char *name, unsigned from, const exp_t *e, unsigned n, int quiet) {
  unsigned i, got = fk.nlog - from;
  int bad = 0;
  for (i = 0; i < n || i < got; i++) {
    const fake_access_t *a = (i < got) ? &fk.log[from + i] : NULL;
    if (!a || i >= n || a->op != e[i].op || a->off != e[i].off || a->val != e[i].val ||
        a->slverr) {
      bad++;
      if (!quiet) {
        printf("  %s access %u: expected ", name, i);
        if (i < n) printf("%c 0x%03x 0x%08x", e[i].op, (unsigned)e[i].off, (unsigned)e[i].val);
        else printf("nothing");
        printf(", got ");
        if (a) printf("%c 0x%03x 0x%08x%s\n", a->op, (unsigned)a->off, (unsigned)a->val,
                      a->slverr ? " PSLVERR" : "");
        else printf("nothing\n");
      }
    }
  }
  return bad;
}

#define EXPECT_SEQ(name, from, arr)                                                    \
  do {                                                                                 \
    int m_ = seq_mismatch(name, from, arr, (unsigned)(sizeof(arr) / sizeof(arr[0])), 0); \
    CHECK(m_ == 0, "%s: register sequence differs from the specification", name);     \
  } while (0)

static vtm_job_t job(uint32_t tag, uint32_t flags) {
  vtm_job_t j;
  memset(&j, 0, sizeof j);
  j.nt = 4;
  j.nr = 4;
  j.modu = VTM_MOD_QAM64;
  j.k = 10;
  j.g = 4;
  j.count = 16;
  j.llr_scale = 0x0180;
  j.llr_clip = 100;
  j.flags = flags;
  j.h_base = 0x1234008000ull;
  j.y_base = 0x1234009004ull;
  j.llr_base = 0x123400A003ull;
  j.h_stride = 64;
  j.y_stride = 16;
  j.job_tag = tag;
  return j;
}

static void start(int cfg) {
  vtm_ops_t ops = {fake_reg_read, fake_reg_write, fake_mem_write, fake_mem_read, &fk};
  unsigned from;
  int rc;
  fake_init(&fk, cfg);
  from = fk.nlog;
  rc = vtm_init(&dev, &ops);
  CHECK(rc == VTM_OK, "vtm_init returned %d", rc);
  {
    const exp_t e[] = {{'R', 0x000, 0x56544D31u}, {'R', 0x004, 0x00010000u},
                       {'R', 0x008, cfg ? 0x06324411u : 0x0B487042u},
                       {'R', 0x00C, cfg ? 0x10u : 0x80u}};
    EXPECT_SEQ("init", from, e);
  }
}

static void test_macro(void) {
  const uint64_t b1 = 0x1234001000ull, b0 = 0x1234002000ull;
  vtm_job_t j;
  vtm_ring_status_t st;
  uint32_t w, s, d, e;
  unsigned from, i;
  int rc;

  start(0);
  CHECK(dev.num_rings == 8 && dev.k_max == 16 && dev.mod_max == 3, "macro CONFIG decode");

  /* Ring set-up: STATE, BASE_LO, BASE_HI, SIZE, DONE_COUNT, CTRL. */
  from = fk.nlog;
  rc = vtm_ring_setup(&dev, 1, b1, 4, 3);
  CHECK(rc == VTM_OK, "setup ring 1: %d", rc);
  {
    const exp_t e1[] = {{'R', 0x158, 0}, {'W', 0x140, 0x34001000u}, {'W', 0x144, 0x12},
                        {'W', 0x148, 4}, {'R', 0x168, 0}, {'W', 0x154, 0x301}};
    EXPECT_SEQ("ring set-up", from, e1);
  }

  /* Submission: CONS read, descriptor in memory, PROD write. */
  j = job(0xBEEF1234u, VTM_FLAG_IRQ_ON_DONE | VTM_FLAG_STATUS_WB);
  from = fk.nlog;
  rc = vtm_submit(&dev, 1, &j);
  CHECK(rc == VTM_OK, "submit A: %d", rc);
  {
    const exp_t e1[] = {{'R', 0x150, 0}, {'W', 0x14C, 1}};
    EXPECT_SEQ("submit", from, e1);
  }
  {
    /* Descriptor layout, word by word. */
    const uint32_t want[16] = {0x000A0244u, 0x3u,        0x4u,        0x10u,
                               0x00640180u, 0x34008000u, 0x34009004u, 0x3400A003u,
                               0x00121212u, 0x40u,       0x10u,       0xBEEF1234u,
                               0,           0,           0,           0};
    /* The job completes only after further reads, so word 14 is still ST_PENDING here. */
    for (i = 0; i < 16; i++) {
      w = fake_mem_word(&fk, b1 + 4 * i);
      CHECK(w == want[i], "descriptor word %u: 0x%08x, layout gives 0x%08x", i, (unsigned)w,
            (unsigned)want[i]);
    }
  }

  /* Completion by polling: DONE_COUNT, STATE, DONE_COUNT. */
  from = fk.nlog;
  rc = vtm_wait_poll(&dev, 1, 10);
  CHECK(rc == VTM_OK, "wait_poll A: %d", rc);
  {
    const exp_t e1[] = {{'R', 0x168, 0}, {'R', 0x158, 1}, {'R', 0x168, 1}};
    EXPECT_SEQ("poll", from, e1);
  }
  from = fk.nlog;
  rc = vtm_job_status(&dev, 1, 0, &w);
  CHECK(rc == VTM_OK && w == 0x12340001u, "status word of A: 0x%08x", (unsigned)w);
  CHECK(fk.nlog == from, "job status must not touch registers");

  /* Two descriptors per doorbell, wrap of PROD, ring full. */
  from = fk.nlog;
  j = job(0x101, VTM_FLAG_IRQ_ON_DONE | VTM_FLAG_STATUS_WB);
  CHECK(vtm_ring_queue(&dev, 1, &j) == VTM_OK, "queue B");
  j = job(0x102, VTM_FLAG_IRQ_ON_DONE | VTM_FLAG_STATUS_WB);
  CHECK(vtm_ring_queue(&dev, 1, &j) == VTM_OK, "queue C");
  CHECK(vtm_ring_doorbell(&dev, 1) == VTM_OK, "doorbell B, C");
  j = job(0x103, VTM_FLAG_IRQ_ON_DONE | VTM_FLAG_STATUS_WB);
  CHECK(vtm_ring_queue(&dev, 1, &j) == VTM_OK, "queue D");
  j = job(0x104, VTM_FLAG_IRQ_ON_DONE | VTM_FLAG_STATUS_WB);
  rc = vtm_ring_queue(&dev, 1, &j);
  CHECK(rc == VTM_E_FULL, "queue E on a ring with SIZE-1 outstanding: %d", rc);
  CHECK(vtm_ring_doorbell(&dev, 1) == VTM_OK, "doorbell D");
  {
    const exp_t e1[] = {{'R', 0x150, 1}, {'R', 0x150, 1}, {'W', 0x14C, 3},
                        {'R', 0x150, 1}, {'R', 0x150, 1}, {'W', 0x14C, 0}};
    EXPECT_SEQ("queue, doorbell, wrap, full", from, e1);
  }

  /* Completion by interrupt status. */
  from = fk.nlog;
  CHECK(vtm_irq_enable(&dev, VTM_IRQ_JOB_DONE | VTM_IRQ_JOB_ERR) == VTM_OK, "irq enable");
  rc = vtm_wait_irq(&dev, 1, 10);
  CHECK(rc == VTM_OK, "wait_irq: %d", rc);
  {
    const exp_t e1[] = {{'W', 0x024, 3},
                        {'R', 0x020, 1}, {'W', 0x020, 1}, {'R', 0x028, 2}, {'W', 0x028, 2},
                        {'R', 0x02C, 0}, {'R', 0x168, 3},
                        {'R', 0x020, 1}, {'W', 0x020, 1}, {'R', 0x028, 2}, {'W', 0x028, 2},
                        {'R', 0x02C, 0}, {'R', 0x168, 4}};
    EXPECT_SEQ("interrupt wait", from, e1);
  }

  from = fk.nlog;
  CHECK(vtm_ring_status(&dev, 1, &st) == VTM_OK, "ring status");
  {
    const exp_t e1[] = {{'R', 0x158, 1}, {'R', 0x150, 0}, {'R', 0x15C, 0},
                        {'R', 0x160, 0}, {'R', 0x164, 0}, {'R', 0x168, 4}};
    EXPECT_SEQ("ring status", from, e1);
  }
  CHECK(st.state == VTM_RING_RUNNING && st.cons == 0 && st.done_count == 4, "status values");

  /* Set-up of an active ring is refused by the driver after reading STATE. */
  from = fk.nlog;
  rc = vtm_ring_setup(&dev, 1, b1, 4, 3);
  CHECK(rc == VTM_E_STATE, "setup of a running ring: %d", rc);
  {
    const exp_t e1[] = {{'R', 0x158, 1}};
    EXPECT_SEQ("refused set-up", from, e1);
  }

  /* Drain with two jobs active and a third waiting. */
  from = fk.nlog;
  CHECK(vtm_ring_setup(&dev, 0, b0, 8, 0) == VTM_OK, "setup ring 0");
  for (i = 0; i < 3; i++) {
    j = job(0x200 + i, VTM_FLAG_STATUS_WB);
    CHECK(vtm_ring_queue(&dev, 0, &j) == VTM_OK, "queue ring 0 job %u", i);
  }
  CHECK(vtm_ring_doorbell(&dev, 0) == VTM_OK, "doorbell ring 0");
  rc = vtm_ring_drain(&dev, 0, 10);
  CHECK(rc == VTM_OK, "drain: %d", rc);
  {
    const exp_t e1[] = {{'R', 0x118, 0}, {'W', 0x100, 0x34002000u}, {'W', 0x104, 0x12},
                        {'W', 0x108, 8}, {'R', 0x128, 0}, {'W', 0x114, 0x001},
                        {'R', 0x110, 0}, {'R', 0x110, 0}, {'R', 0x110, 0}, {'W', 0x10C, 3},
                        {'R', 0x118, 1}, {'W', 0x114, 0x003},
                        {'R', 0x118, 2}, {'R', 0x118, 2}, {'R', 0x118, 2}, {'R', 0x118, 4}};
    EXPECT_SEQ("drain", from, e1);
  }
  CHECK(fk.ring[0].cons == 2, "drain completed the two active jobs only");

  /* Restart, two more jobs, abort with two jobs active. */
  from = fk.nlog;
  CHECK(vtm_ring_restart(&dev, 0) == VTM_OK, "restart ring 0");
  fk.job_latency = 100;
  j = job(0x203, VTM_FLAG_STATUS_WB);
  CHECK(vtm_submit(&dev, 0, &j) == VTM_OK, "submit ring 0 job 3");
  j = job(0x204, VTM_FLAG_STATUS_WB);
  CHECK(vtm_submit(&dev, 0, &j) == VTM_OK, "submit ring 0 job 4");
  rc = vtm_ring_abort(&dev, 0, 10);
  CHECK(rc == VTM_OK, "abort: %d", rc);
  {
    const exp_t e1[] = {{'R', 0x118, 4}, {'W', 0x114, 0x001},
                        {'R', 0x110, 2}, {'W', 0x10C, 4}, {'R', 0x110, 2}, {'W', 0x10C, 5},
                        {'R', 0x118, 1}, {'W', 0x114, 0x005},
                        {'R', 0x118, 3}, {'R', 0x118, 3}, {'R', 0x118, 4},
                        {'W', 0x020, 2}, {'W', 0x02C, 1}, {'R', 0x02C, 0}};
    EXPECT_SEQ("restart and abort", from, e1);
  }
  for (i = 0; i < 5; i++) {
    const uint32_t want[5] = {0x02000001u, 0x02010001u, 0x02020006u, 0x02030006u, 0};
    CHECK(vtm_job_status(&dev, 0, i, &w) == VTM_OK && w == want[i],
          "ring 0 status word %u: 0x%08x, expected 0x%08x", i, (unsigned)w, (unsigned)want[i]);
  }
  from = fk.nlog;
  rc = vtm_wait_poll(&dev, 0, 10);
  CHECK(rc == VTM_E_HALTED, "wait on a stopped ring with a job left: %d", rc);
  {
    const exp_t e1[] = {{'R', 0x128, 4}, {'R', 0x118, 4}, {'R', 0x128, 4}};
    EXPECT_SEQ("poll on a stopped ring", from, e1);
  }

  /* Descriptor read error: halt, status registers, restart. */
  fk.job_latency = 2;
  fk.ring[1].desc_err_at_cons = 1;
  from = fk.nlog;
  j = job(0xF00D, VTM_FLAG_IRQ_ON_DONE | VTM_FLAG_STATUS_WB);
  CHECK(vtm_submit(&dev, 1, &j) == VTM_OK, "submit F");
  rc = vtm_wait_poll(&dev, 1, 10);
  CHECK(rc == VTM_E_HALTED, "wait on a halted ring: %d", rc);
  CHECK(vtm_ring_status(&dev, 1, &st) == VTM_OK, "status of the halted ring");
  CHECK(vtm_ring_restart(&dev, 1) == VTM_OK, "restart ring 1");
  rc = vtm_wait_poll(&dev, 1, 10);
  CHECK(rc == VTM_OK, "wait after restart: %d", rc);
  CHECK(vtm_irq_service(&dev, &s, &d, &e) == VTM_OK && s == 3 && d == 2 && e == 2,
        "irq service: status %u done %u err %u", (unsigned)s, (unsigned)d, (unsigned)e);
  {
    const exp_t e1[] = {{'R', 0x150, 0}, {'W', 0x14C, 1},
                        {'R', 0x168, 4}, {'R', 0x158, 5}, {'R', 0x168, 4},
                        {'R', 0x158, 5}, {'R', 0x150, 0}, {'R', 0x15C, 3},
                        {'R', 0x160, 0x34001000u}, {'R', 0x164, 0x12}, {'R', 0x168, 4},
                        {'R', 0x158, 5}, {'W', 0x154, 0x301},
                        {'R', 0x168, 4}, {'R', 0x158, 1}, {'R', 0x168, 5},
                        {'R', 0x020, 3}, {'W', 0x020, 3}, {'R', 0x028, 2}, {'W', 0x028, 2},
                        {'R', 0x02C, 2}, {'W', 0x02C, 2}};
    EXPECT_SEQ("descriptor error, halt, restart", from, e1);
  }
  CHECK(st.state == VTM_RING_HALTED && st.err_code == VTM_ST_DESC_ERR && st.err_addr == b1 &&
            st.cons == 0,
        "halt status: state %u code %u addr 0x%llx cons %u", (unsigned)st.state,
        (unsigned)st.err_code, (unsigned long long)st.err_addr, (unsigned)st.cons);

  /* Jobs the block would reject are refused without any access. */
  from = fk.nlog;
  j = job(1, 0);
  j.g = 4097;
  CHECK(vtm_submit(&dev, 1, &j) == VTM_E_ARG, "G above 4096 refused");
  j.g = 0;
  CHECK(vtm_submit(&dev, 1, &j) == VTM_E_ARG, "G 0 refused");
  j = job(1, 0);
  j.k = 17;
  CHECK(vtm_submit(&dev, 1, &j) == VTM_E_ARG, "K above K_MAX refused");
  j = job(1, 0);
  j.y_base += 2;
  CHECK(vtm_submit(&dev, 1, &j) == VTM_E_ARG, "y base not a multiple of 4 refused");
  j = job(1, 0);
  j.llr_clip = 0;
  CHECK(vtm_submit(&dev, 1, &j) == VTM_E_ARG, "clip 0 refused");
  j = job(1, 0);
  j.nr = 3;
  CHECK(vtm_submit(&dev, 1, &j) == VTM_E_ARG, "NR below NT refused");
  CHECK(vtm_ring_setup(&dev, 1, b1 + 32, 4, 3) == VTM_E_ARG, "ring base not 64-byte aligned");
  CHECK(vtm_ring_setup(&dev, 1, b1, 1, 3) == VTM_E_ARG, "ring size 1");
  CHECK(fk.nlog == from, "refused calls made %u register accesses", fk.nlog - from);
}

static void test_testchip(void) {
  vtm_job_t j;
  uint32_t w[16];
  unsigned from;
  start(1);
  CHECK(dev.num_rings == 2 && dev.k_max == 4 && dev.mod_max == 2, "test-chip CONFIG decode");
  from = fk.nlog;
  CHECK(vtm_ring_setup(&dev, 2, 0x1234001000ull, 4, 1) == VTM_E_ARG, "ring 2 absent");
  CHECK(fk.nlog == from, "no access for an absent ring");
  j = job(1, 0);
  CHECK(vtm_desc_encode(&dev, &j, w) == VTM_E_ARG, "K 10 above the test-chip K_MAX");
  j.k = 4;
  CHECK(vtm_desc_encode(&dev, &j, w) == VTM_OK, "K 4, 64-QAM legal on the test chip");
  j.modu = VTM_MOD_QAM256;
  CHECK(vtm_desc_encode(&dev, &j, w) == VTM_E_ARG, "256-QAM above the test-chip MOD_MAX");
  /* Every G from 1 to 4096 is legal (groups above 4 go through the rotation replay). */
  j = job(1, 0);
  j.k = 4;
  j.g = 5;
  CHECK(vtm_desc_encode(&dev, &j, w) == VTM_OK && w[2] == 0x5u, "G 5 legal, word 2 0x%x", w[2]);
  j.g = 4096;
  CHECK(vtm_desc_encode(&dev, &j, w) == VTM_OK && w[2] == 0x1000u, "G 4096 legal, word 2 0x%x",
        w[2]);
  CHECK(fk.nlog == from, "descriptor encoding made %u register accesses", fk.nlog - from);
}


/* Bandwidth regulation and clock gating (chapter "Registers", ring registers BW_RATE, BW_BURST,
 * BW_LEVEL, programming sequence "Bandwidth regulation of ring r", CTRL.CG_DIS). Offsets and
 * values are written out from the register map, not taken from the header. */
static void test_bw_cg(void) {
  uint32_t lvl;
  unsigned from;
  start(0);
  CHECK(vtm_bw_rate_permille(10) == 655u, "1 %% of the bus is RATE 655");
  CHECK(vtm_bw_rate_permille(1) == 66u, "0.1 %% of the bus is RATE 66");
  CHECK(vtm_bw_rate_permille(1000) == 0x10000u, "the whole bus is RATE 0x1_0000");
  {
    const exp_t e[] = {{'W', 0x100 + 3 * 0x40 + 0x30, 200}, {'W', 0x100 + 3 * 0x40 + 0x2C,
                                                              0x80000000u | 655u}};
    from = fk.nlog;
    CHECK(vtm_ring_bw_set(&dev, 3, 655, 200) == VTM_OK, "regulate ring 3");
    EXPECT_SEQ("bandwidth regulation", from, e);
    CHECK(fk.ring[3].bw_rate == (0x80000000u | 655u) && fk.ring[3].bw_burst == 200,
          "BW_RATE and BW_BURST reached the model");
  }
  from = fk.nlog;
  CHECK(vtm_ring_bw_set(&dev, 3, 0x10001u, 200) == VTM_E_ARG, "a rate above 1.0 refused");
  CHECK(vtm_ring_bw_set(&dev, 3, 655, 63) == VTM_E_ARG, "a burst below 64 refused");
  CHECK(vtm_ring_bw_set(&dev, 8, 655, 64) == VTM_E_ARG, "ring 8 absent");
  CHECK(fk.nlog == from, "no access for a refused regulation");
  fk.ring[3].bw_level = 0x00123456u;
  CHECK(vtm_ring_bw_level(&dev, 3, &lvl) == VTM_OK && lvl == 0x00123456u, "BW_LEVEL read");
  {
    const exp_t e[] = {{'W', 0x100 + 3 * 0x40 + 0x2C, 0}, {'R', 0x100 + 3 * 0x40 + 0x34,
                                                            200u << 16}};
    from = fk.nlog;
    CHECK(vtm_ring_bw_off(&dev, 3) == VTM_OK, "regulation off");
    CHECK(vtm_ring_bw_level(&dev, 3, &lvl) == VTM_OK && lvl == (200u << 16),
          "the bucket full with regulation off");
    EXPECT_SEQ("regulation off", from, e);
  }
  /* CTRL: LLR_INV and CG_DIS each keep the other. */
  {
    const exp_t e[] = {{'W', 0x010, 1}, {'W', 0x010, 3}, {'W', 0x010, 2}, {'W', 0x010, 0}};
    from = fk.nlog;
    CHECK(vtm_set_llr_invert(&dev, 1) == VTM_OK, "LLR_INV set");
    CHECK(vtm_set_clock_gating(&dev, 0) == VTM_OK, "clock gating off");
    CHECK(vtm_set_llr_invert(&dev, 0) == VTM_OK, "LLR_INV cleared");
    CHECK(vtm_set_clock_gating(&dev, 1) == VTM_OK, "clock gating on");
    EXPECT_SEQ("CTRL", from, e);
  }
}

/* Debug windows: counter snapshot and overflow service, trace read-out, capture (chapter
 * "Registers", programming sequences "Counter snapshot", "Counter overflow interrupt", "Trace
 * read-out", "Capture"). cfg 0 macro-cell, 1 test-chip. */
static void test_debug(int cfg) {
  unsigned from, n, i;
  uint32_t vals[3], ovf[3], dropped;
  vtm_trace_entry_t te[4];
  vtm_capture_t cap;
  start(cfg);
  /* Counter snapshot: RUN = 0, then the counters in the order asked. Lane 1 exists only in the
   * macro-cell configuration (index 48 + 8 + 4 = 60). */
  {
    const unsigned idx[3] = {0, 16 + 2, 48 + 4};
    const exp_t e[] = {{'W', 0x400, 0}, {'R', 0x500, 1000}, {'R', 0x548, 77}, {'R', 0x5D0, 5}};
    fk.cnt[0] = 1000;
    fk.cnt[18] = 77;
    fk.cnt[52] = 5;
    from = fk.nlog;
    CHECK(vtm_cnt_snapshot(&dev, idx, 3, vals) == VTM_OK, "counter snapshot");
    EXPECT_SEQ("counter snapshot", from, e);
    CHECK(vals[0] == 1000 && vals[1] == 77 && vals[2] == 5, "snapshot values");
  }
  from = fk.nlog;
  CHECK(vtm_cnt_read(&dev, 60, &vals[0]) == (cfg ? VTM_E_ARG : VTM_OK), "lane 1 counter");
  CHECK(vtm_cnt_read(&dev, 15, &vals[0]) == VTM_E_ARG, "index 15 is not a counter");
  CHECK(vtm_cnt_read(&dev, 16 + 11, &vals[0]) == VTM_E_ARG, "engine offset 11 is not a counter");
  CHECK(vtm_cnt_read(&dev, 88, &vals[0]) == VTM_E_ARG, "index 88 is not a counter");
  CHECK(fk.nlog == from + (cfg ? 0u : 1u), "no access for a counter that is not built");
  /* Gated-cycle counters (engine offset 10, lane offset 7) and the throttled counter of ring r
   * (80 + r): ring 2 exists only in the macro-cell configuration. */
  from = fk.nlog;
  CHECK(vtm_cnt_read(&dev, 16 + 10, &vals[0]) == VTM_OK, "engine 0 gated counter");
  CHECK(vtm_cnt_read(&dev, 48 + 7, &vals[0]) == VTM_OK, "lane 0 gated counter");
  CHECK(vtm_cnt_read(&dev, 80 + 1, &vals[0]) == VTM_OK, "ring 1 throttled counter");
  CHECK(vtm_cnt_read(&dev, 80 + 2, &vals[0]) == (cfg ? VTM_E_ARG : VTM_OK), "ring 2 counter");
  CHECK(fk.nlog == from + (cfg ? 3u : 4u), "one access per built counter");
  {
    const exp_t e[] = {{'W', 0x4FC + 4, 0xFFFFFFF0u}, {'W', 0x400, 3}};
    from = fk.nlog;
    CHECK(vtm_cnt_write(&dev, 0, 0xFFFFFFF0u) == VTM_OK, "counter preload");
    CHECK(vtm_cnt_ctrl(&dev, 1, 1) == VTM_OK, "run and clear");
    EXPECT_SEQ("counter preload, run", from, e);
    CHECK(fk.cnt[0] == 0 && fk.cnt_run == 1, "clear and run reached the model");
  }
  /* Overflow service: each non-zero flag register written back, then IRQ_STATUS.CNT_OVF. */
  {
    const exp_t e[] = {{'R', 0x410, 0x8u},  {'W', 0x410, 0x8u}, {'R', 0x414, 0},
                       {'R', 0x418, 0x10u}, {'W', 0x418, 0x10u}, {'W', 0x020, 0x4u}};
    fk.cnt_ovf[0] = 0x8;
    fk.cnt_ovf[2] = 0x10;
    fk.irq_status = 0x4;
    from = fk.nlog;
    CHECK(vtm_cnt_ovf_service(&dev, ovf) == VTM_OK, "overflow service");
    EXPECT_SEQ("overflow service", from, e);
    CHECK(ovf[0] == 0x8 && ovf[1] == 0 && ovf[2] == 0x10, "overflow flags returned");
    CHECK(fk.cnt_ovf[0] == 0 && fk.cnt_ovf[2] == 0 && fk.irq_status == 0, "flags cleared");
  }
  /* Trace start and read-out of a wrapped trace: the oldest entry is at TRACE_WPTR. */
  {
    const uint32_t depth = cfg ? 64u : 2048u;
    const exp_t e1[] = {{'W', 0x804, 0x000300FFu}, {'W', 0x800, 0x7u}};
    const exp_t e2[] = {{'R', 0x800, 0x3u},       {'W', 0x800, 0x2u},
                        {'R', 0x808, 0x3u},       {'R', 0x810, depth},
                        {'R', 0x80C, 5u},         {'R', 0x814, 9u},
                        {'W', 0x818, 5u},         {'R', 0x820, 100u},
                        {'R', 0x824, 0x12340082u}, {'R', 0x828, 0x00007u},
                        {'R', 0x820, 101u},       {'R', 0x824, 0x00000018u},
                        {'R', 0x828, 0x41u}};
    from = fk.nlog;
    CHECK(vtm_trace_start(&dev, 1, 0x000300FFu) == VTM_OK, "trace start");
    EXPECT_SEQ("trace start", from, e1);
    fk.trc_count = depth;
    fk.trc_wptr = 5;
    fk.trc_wrapped = 1;
    fk.trc_dropped = 9;
    fk.trc_ent[5][0] = 100;
    fk.trc_ent[5][1] = 0x12340082u; /* TILE, ring 0, engine 1, tag 0x1234 */
    fk.trc_ent[5][2] = 7;
    fk.trc_ent[6][0] = 101;
    fk.trc_ent[6][1] = 0x18u; /* STATE, ring 1 */
    fk.trc_ent[6][2] = 0x41u;
    from = fk.nlog;
    CHECK(vtm_trace_read(&dev, te, 2, &n, &dropped) == VTM_OK, "trace read");
    EXPECT_SEQ("trace read-out", from, e2);
    CHECK(n == 2 && dropped == 9, "entries read, dropped count");
    CHECK(te[0].time == 100 && te[0].kind == 2 && te[0].ring == 0 && te[0].engine == 1 &&
              te[0].tag == 0x1234 && te[0].arg == 7,
          "entry 0 decoded");
    CHECK(te[1].time == 101 && te[1].kind == 8 && te[1].ring == 1 && te[1].engine == 0 &&
              te[1].tag == 0 && te[1].arg == 0x41,
          "entry 1 decoded");
    CHECK(fk.trc_en == 0 && fk.trc_wrap == 1, "trace stopped, mode kept");
  }
  /* Capture: arm, then read only once DONE. */
  {
    const exp_t e1[] = {{'W', 0xC08, 1}, {'W', 0xC0C, 0xBEEFu}, {'W', 0xC10, 123}, {'W', 0xC00, 1}};
    unsigned expect_reads;
    from = fk.nlog;
    CHECK(vtm_capture_arm(&dev, 1, 0xBEEF, 123) == VTM_OK, "capture arm");
    EXPECT_SEQ("capture arm", from, e1);
    CHECK(vtm_capture_arm(&dev, 1, 0x10000u, 0) == VTM_E_ARG, "tag above 16 bits refused");
    CHECK(vtm_capture_read(&dev, &cap) == VTM_E_STATE, "capture read before DONE");
    fk.cap_status = 0x4 | (cfg ? 0u : 0x20u);
    fk.cap_params = 0x000A0244u;
    fk.cap_r[5] = 0x00010002u;
    fk.cap_z[3] = 0xFFFB0000u;
    fk.cap_llr[7] = 0x7F80017Fu;
    fk.cap_surv[3][0] = 0x12345;
    fk.cap_surv[3][2] = 0x07000000u;
    from = fk.nlog;
    CHECK(vtm_capture_read(&dev, &cap) == VTM_OK, "capture read");
    expect_reads = 4 + 16 + 4 + 8 + 3 * (cfg ? 4u : 16u);
    CHECK(fk.nlog - from == expect_reads, "capture read: %u accesses, expected %u",
          fk.nlog - from, expect_reads);
    for (i = from; i < fk.nlog; i++) CHECK(fk.log[i].op == 'R' && !fk.log[i].slverr,
                                           "capture read access %u", i - from);
    CHECK(cap.params == 0x000A0244u && cap.r[1][1] == 0x00010002u && cap.z[3] == 0xFFFB0000u &&
              cap.llr[7] == 0x7F80017Fu && cap.surv_ped[3] == 0x12345 &&
              cap.surv_sym[3][1] == 0x07000000u,
          "captured values");
  }
}

/* The checks above can fail: the model flags rule breaks and the comparison flags PSLVERR. */
static void test_checker(void) {
  const exp_t e1[] = {{'W', 0x110, 5}};
  uint32_t v;
  unsigned from, viol;
  fake_init(&fk, 0);
  printf("self-check of the model: the two rule violations reported next are provoked\n");
  from = fk.nlog;
  CHECK(fake_reg_write(&fk, 0x110, 5) != 0, "write of read-only CONS answers PSLVERR");
  CHECK(seq_mismatch("self-check", from, e1, 1, 1) == 1, "comparison ignores PSLVERR");
  CHECK(fake_reg_read(&fk, 0x404, &v) != 0 && v == 0, "0x404 answers PSLVERR");
  CHECK(fake_reg_read(&fk, 0x53C, &v) != 0, "counter index 15 answers PSLVERR");
  CHECK(fake_reg_read(&fk, 0x81C, &v) != 0, "0x81C answers PSLVERR");
  CHECK(fake_reg_write(&fk, 0x808, 0) != 0, "TRACE_STATUS write answers PSLVERR");
  CHECK(fake_reg_read(&fk, 0xD0C, &v) != 0, "survivor word 3 answers PSLVERR");
  CHECK(fake_reg_read(&fk, 0xE00, &v) != 0, "0xE00 answers PSLVERR");
  CHECK(fake_reg_read(&fk, 0x300, &v) != 0, "0x300 answers PSLVERR");
  CHECK(fake_reg_read(&fk, 0x012, &v) != 0, "unaligned offset answers PSLVERR");
  CHECK(fake_reg_write(&fk, 0x108, 1) != 0, "SIZE 1 refused");
  CHECK(fake_reg_write(&fk, 0x114, 1) != 0, "ENABLE with SIZE 0 refused");
  viol = fk.violations;
  fake_reg_write(&fk, 0x100, 0x34000000u);
  fake_reg_write(&fk, 0x104, 0x12);
  fake_reg_write(&fk, 0x108, 4);
  fake_reg_write(&fk, 0x114, 0x21);
  CHECK(fk.violations == viol + 1, "reserved CTRL bit not flagged");
  CHECK(fake_reg_write(&fk, 0x108, 8) != 0, "SIZE write on a running ring refused");
  fake_mem_put_word(&fk, 0x1234000000ull + 56, 1);
  fake_reg_write(&fk, 0x10C, 1);
  CHECK(fk.violations == viol + 2, "doorbell over a non-PENDING descriptor not flagged");
  fake_init(&fk, 0);
}

int main(void) {
  test_checker();
  test_macro();
  test_bw_cg();
  CHECK(fk.violations == 0, "register map rules broken %u times, last: %s", fk.violations,
        fk.last_violation);
  test_testchip();
  CHECK(fk.violations == 0, "register map rules broken on the test chip");
  test_debug(0);
  CHECK(fk.violations == 0, "register map rules broken by the debug sequences, macro-cell");
  test_debug(1);
  CHECK(fk.violations == 0, "register map rules broken by the debug sequences, test-chip");
  if (failures) {
    printf("%d check(s) failed\nTEST FAILED\n", failures);
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
