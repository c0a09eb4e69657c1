/* vtm_driver.c: small driver for the Vantage-MIMO receive block (see vtm_driver.h).
 * Every register access goes through dev->ops; every sequence is one of the programming
 * sequences of the specification, chapter "Registers".
 */
#include "vtm_driver.h"

static int rd(vtm_dev_t *dev, uint32_t off, uint32_t *v) {
  return dev->ops.reg_read(dev->ops.ctx, off, v) ? VTM_E_BUS : VTM_OK;
}

static int wr(vtm_dev_t *dev, uint32_t off, uint32_t v) {
  return dev->ops.reg_write(dev->ops.ctx, off, v) ? VTM_E_BUS : VTM_OK;
}

static int ring_ok(const vtm_dev_t *dev, unsigned ring) {
  return ring < dev->num_rings && ring < VTM_DRV_RINGS_MAX;
}

static uint32_t ring_ctrl_value(const vtm_ring_t *r, uint32_t extra) {
  return VTM_PUT(r->weight, VTM_RCTRL_WEIGHT_MSB, VTM_RCTRL_WEIGHT_LSB) |
         (r->enable ? VTM_RCTRL_ENABLE : 0u) | extra;
}

static int read_state(vtm_dev_t *dev, unsigned ring, uint32_t *state) {
  uint32_t v;
  int rc = rd(dev, VTM_RING_REG(ring, VTM_RR_STATE), &v);
  *state = v & VTM_RING_STATE_MASK;
  return rc;
}

/* Jobs completed since set-up cover every submitted job (modulo-2^32 counts). */
static int all_done(const vtm_ring_t *r, uint32_t done_count) {
  uint32_t completed = done_count - r->done_base;
  return (int32_t)(completed - r->submitted) >= 0;
}

int vtm_init(vtm_dev_t *dev, const vtm_ops_t *ops) {
  uint32_t v;
  unsigned i;
  int rc;
  if (!dev || !ops || !ops->reg_read || !ops->reg_write) return VTM_E_ARG;
  dev->ops = *ops;
  dev->irq_pending_done = 0;
  dev->irq_pending_err = 0;
  dev->ctrl = 0; /* CTRL reset value */
  for (i = 0; i < VTM_DRV_RINGS_MAX; i++) {
    vtm_ring_t z = {0, 0, 0, 0, 0, 0, 0, 0};
    dev->ring[i] = z;
  }
  if ((rc = rd(dev, VTM_REG_ID, &v)) != VTM_OK) return rc;
  if (v != VTM_ID_VALUE) return VTM_E_ID;
  if ((rc = rd(dev, VTM_REG_VERSION, &v)) != VTM_OK) return rc;
  if ((v >> 16) != (VTM_VERSION_VALUE >> 16)) return VTM_E_ID;
  if ((rc = rd(dev, VTM_REG_CONFIG, &dev->config)) != VTM_OK) return rc;
  if ((rc = rd(dev, VTM_REG_CONFIG2, &dev->config2)) != VTM_OK) return rc;
  dev->num_rings = VTM_GET(dev->config, VTM_CONFIG_NUM_RINGS_MSB, VTM_CONFIG_NUM_RINGS_LSB);
  dev->k_max = VTM_GET(dev->config, VTM_CONFIG_K_MAX_MSB, VTM_CONFIG_K_MAX_LSB);
  dev->num_qr = VTM_GET(dev->config, VTM_CONFIG_NUM_QR_MSB, VTM_CONFIG_NUM_QR_LSB);
  dev->num_lanes = VTM_GET(dev->config, VTM_CONFIG_NUM_LANES_MSB, VTM_CONFIG_NUM_LANES_LSB);
  dev->mod_max = VTM_GET(dev->config, VTM_CONFIG_MOD_MAX_MSB, VTM_CONFIG_MOD_MAX_LSB);
  if (dev->num_rings == 0 || dev->num_rings > VTM_DRV_RINGS_MAX) return VTM_E_ID;
  return VTM_OK;
}

int vtm_set_llr_invert(vtm_dev_t *dev, int invert) {
  uint32_t v;
  if (!dev) return VTM_E_ARG;
  v = (dev->ctrl & ~VTM_CTRL_LLR_INV) | (invert ? VTM_CTRL_LLR_INV : 0u);
  dev->ctrl = v;
  return wr(dev, VTM_REG_CTRL, v);
}

int vtm_set_clock_gating(vtm_dev_t *dev, int enable) {
  uint32_t v;
  if (!dev) return VTM_E_ARG;
  v = (dev->ctrl & ~VTM_CTRL_CG_DIS) | (enable ? 0u : VTM_CTRL_CG_DIS);
  dev->ctrl = v;
  return wr(dev, VTM_REG_CTRL, v);
}

uint32_t vtm_bw_rate_permille(unsigned permille) {
  if (permille > 1000u) permille = 1000u;
  return (uint32_t)(((uint64_t)permille * VTM_BW_RATE_MAX + 500u) / 1000u);
}

int vtm_ring_bw_set(vtm_dev_t *dev, unsigned ring, uint32_t rate, uint32_t burst) {
  int rc;
  if (!dev || !ring_ok(dev, ring) || rate > VTM_BW_RATE_MAX || burst < VTM_BW_BURST_MIN ||
      burst > 0xFFFFu)
    return VTM_E_ARG;
  if ((rc = wr(dev, VTM_RING_REG(ring, VTM_RR_BW_BURST), burst))) return rc;
  return wr(dev, VTM_RING_REG(ring, VTM_RR_BW_RATE), VTM_BW_RATE_EN | rate);
}

int vtm_ring_bw_off(vtm_dev_t *dev, unsigned ring) {
  if (!dev || !ring_ok(dev, ring)) return VTM_E_ARG;
  return wr(dev, VTM_RING_REG(ring, VTM_RR_BW_RATE), 0u);
}

int vtm_ring_bw_level(vtm_dev_t *dev, unsigned ring, uint32_t *level) {
  if (!dev || !level || !ring_ok(dev, ring)) return VTM_E_ARG;
  return rd(dev, VTM_RING_REG(ring, VTM_RR_BW_LEVEL), level);
}

int vtm_set_axi_attr(vtm_dev_t *dev, unsigned arcache, unsigned arprot, unsigned awcache,
                     unsigned awprot) {
  if (arcache > 15u || awcache > 15u || arprot > 7u || awprot > 7u) return VTM_E_ARG;
  return wr(dev, VTM_REG_AXI_ATTR,
            VTM_PUT(arcache, VTM_AXI_ATTR_ARCACHE_MSB, VTM_AXI_ATTR_ARCACHE_LSB) |
                VTM_PUT(arprot, VTM_AXI_ATTR_ARPROT_MSB, VTM_AXI_ATTR_ARPROT_LSB) |
                VTM_PUT(awcache, VTM_AXI_ATTR_AWCACHE_MSB, VTM_AXI_ATTR_AWCACHE_LSB) |
                VTM_PUT(awprot, VTM_AXI_ATTR_AWPROT_MSB, VTM_AXI_ATTR_AWPROT_LSB));
}

int vtm_irq_enable(vtm_dev_t *dev, uint32_t mask) {
  if (mask & ~VTM_IRQ_ALL) return VTM_E_ARG;
  return wr(dev, VTM_REG_IRQ_ENABLE, mask);
}

int vtm_desc_encode(const vtm_dev_t *dev, const vtm_job_t *j, uint32_t w[VTM_DESC_WORDS]) {
  const uint64_t amax = (uint64_t)1 << VTM_ADDR_BITS;
  unsigned i;
  if (!dev || !j || !w) return VTM_E_ARG;
  if (j->nt < 1 || j->nt > VTM_NT_MAX) return VTM_E_ARG;
  if (j->nr < j->nt || j->nr > VTM_NR_MAX) return VTM_E_ARG;
  if (j->modu > dev->mod_max) return VTM_E_ARG;
  if (j->k < 1 || j->k > dev->k_max) return VTM_E_ARG;
  if (j->g < 1 || j->g > VTM_G_MAX) return VTM_E_ARG;
  if (j->count < 1 || j->count > VTM_VCOUNT_MAX) return VTM_E_ARG;
  if (j->llr_scale > 0xFFFFu) return VTM_E_ARG;
  if (j->llr_clip < 1 || j->llr_clip > VTM_LLR_CLIP_MAX) return VTM_E_ARG;
  if (j->flags & ~(VTM_FLAG_IRQ_ON_DONE | VTM_FLAG_STATUS_WB | VTM_FLAG_CAPTURE |
                   VTM_FLAG_SINGLE_STEP))
    return VTM_E_ARG;
  if ((j->h_base | j->y_base | j->h_stride | j->y_stride) & 3u) return VTM_E_ARG;
  if (j->h_base >= amax || j->y_base >= amax || j->llr_base >= amax) return VTM_E_ARG;
  for (i = 0; i < VTM_DESC_WORDS; i++) w[i] = 0;
  w[VTM_DW_SIZES] = VTM_PUT(j->nt, VTM_SIZES_NT_MSB, VTM_SIZES_NT_LSB) |
                    VTM_PUT(j->nr, VTM_SIZES_NR_MSB, VTM_SIZES_NR_LSB) |
                    VTM_PUT(j->modu, VTM_SIZES_MOD_MSB, VTM_SIZES_MOD_LSB) |
                    VTM_PUT(j->k, VTM_SIZES_K_MSB, VTM_SIZES_K_LSB);
  w[VTM_DW_FLAGS] = j->flags;
  w[VTM_DW_GROUP] = VTM_PUT(j->g, VTM_GROUP_G_MSB, VTM_GROUP_G_LSB);
  w[VTM_DW_COUNT] = VTM_PUT(j->count, VTM_COUNT_V_MSB, VTM_COUNT_V_LSB);
  w[VTM_DW_LLR] = VTM_PUT(j->llr_scale, VTM_LLR_SCALE_MSB, VTM_LLR_SCALE_LSB) |
                  VTM_PUT(j->llr_clip, VTM_LLR_CLIP_MSB, VTM_LLR_CLIP_LSB);
  w[VTM_DW_H_BASE] = (uint32_t)j->h_base;
  w[VTM_DW_Y_BASE] = (uint32_t)j->y_base;
  w[VTM_DW_LLR_BASE] = (uint32_t)j->llr_base;
  w[VTM_DW_BASE_HI] =
      VTM_PUT((uint32_t)(j->h_base >> 32), VTM_BASE_HI_H_MSB, VTM_BASE_HI_H_LSB) |
      VTM_PUT((uint32_t)(j->y_base >> 32), VTM_BASE_HI_Y_MSB, VTM_BASE_HI_Y_LSB) |
      VTM_PUT((uint32_t)(j->llr_base >> 32), VTM_BASE_HI_LLR_MSB, VTM_BASE_HI_LLR_LSB);
  w[VTM_DW_H_STRIDE] = j->h_stride;
  w[VTM_DW_Y_STRIDE] = j->y_stride;
  w[VTM_DW_JOB_TAG] = j->job_tag;
  w[VTM_DW_STATUS] = VTM_ST_PENDING;
  return VTM_OK;
}

int vtm_ring_setup(vtm_dev_t *dev, unsigned ring, uint64_t base, uint32_t size, unsigned weight) {
  vtm_ring_t *r;
  uint32_t state;
  int rc;
  if (!dev || !ring_ok(dev, ring)) return VTM_E_ARG;
  if ((base & (VTM_DESC_BYTES - 1u)) || base >= ((uint64_t)1 << VTM_ADDR_BITS)) return VTM_E_ARG;
  if (size < VTM_RING_SIZE_MIN || size > VTM_RING_SIZE_MAX || weight > 15u) return VTM_E_ARG;
  r = &dev->ring[ring];
  if ((rc = read_state(dev, ring, &state)) != VTM_OK) return rc;
  if (state != VTM_RING_IDLE && state != VTM_RING_STOPPED && state != VTM_RING_HALTED)
    return VTM_E_STATE;
  if ((rc = wr(dev, VTM_RING_REG(ring, VTM_RR_BASE_LO), (uint32_t)base & VTM_RING_BASE_LO_MASK)))
    return rc;
  if ((rc = wr(dev, VTM_RING_REG(ring, VTM_RR_BASE_HI),
               (uint32_t)(base >> 32) & VTM_RING_BASE_HI_MASK)))
    return rc;
  if ((rc = wr(dev, VTM_RING_REG(ring, VTM_RR_SIZE), size))) return rc;
  if ((rc = rd(dev, VTM_RING_REG(ring, VTM_RR_DONE_COUNT), &r->done_base))) return rc;
  r->base = base;
  r->size = size;
  r->prod = 0;
  r->submitted = 0;
  r->queued = 0;
  r->weight = weight;
  r->enable = 1;
  return wr(dev, VTM_RING_REG(ring, VTM_RR_CTRL), ring_ctrl_value(r, 0));
}

int vtm_ring_queue(vtm_dev_t *dev, unsigned ring, const vtm_job_t *job) {
  uint32_t w[VTM_DESC_WORDS];
  uint8_t bytes[VTM_DESC_BYTES];
  uint32_t cons, next;
  vtm_ring_t *r;
  unsigned i;
  int rc;
  if (!dev || !ring_ok(dev, ring) || !dev->ops.mem_write) return VTM_E_ARG;
  r = &dev->ring[ring];
  if (r->size < VTM_RING_SIZE_MIN) return VTM_E_STATE;
  if ((rc = vtm_desc_encode(dev, job, w)) != VTM_OK) return rc;
  if ((rc = rd(dev, VTM_RING_REG(ring, VTM_RR_CONS), &cons)) != VTM_OK) return rc;
  next = (r->prod + 1u == r->size) ? 0u : r->prod + 1u;
  if (next == (cons & VTM_RING_IDX_MASK)) return VTM_E_FULL;
  for (i = 0; i < VTM_DESC_WORDS; i++) { /* little endian */
    bytes[4 * i + 0] = (uint8_t)(w[i]);
    bytes[4 * i + 1] = (uint8_t)(w[i] >> 8);
    bytes[4 * i + 2] = (uint8_t)(w[i] >> 16);
    bytes[4 * i + 3] = (uint8_t)(w[i] >> 24);
  }
  if (dev->ops.mem_write(dev->ops.ctx, r->base + (uint64_t)r->prod * VTM_DESC_BYTES, bytes,
                         sizeof bytes))
    return VTM_E_BUS;
  r->prod = next;
  r->queued++;
  return VTM_OK;
}

int vtm_ring_doorbell(vtm_dev_t *dev, unsigned ring) {
  vtm_ring_t *r;
  int rc;
  if (!dev || !ring_ok(dev, ring)) return VTM_E_ARG;
  r = &dev->ring[ring];
  if (r->queued == 0) return VTM_OK;
  if ((rc = wr(dev, VTM_RING_REG(ring, VTM_RR_PROD), r->prod)) != VTM_OK) return rc;
  r->submitted += r->queued;
  r->queued = 0;
  return VTM_OK;
}

int vtm_submit(vtm_dev_t *dev, unsigned ring, const vtm_job_t *job) {
  int rc = vtm_ring_queue(dev, ring, job);
  if (rc != VTM_OK) return rc;
  return vtm_ring_doorbell(dev, ring);
}

int vtm_ring_status(vtm_dev_t *dev, unsigned ring, vtm_ring_status_t *st) {
  uint32_t lo, hi;
  int rc;
  if (!dev || !st || !ring_ok(dev, ring)) return VTM_E_ARG;
  if ((rc = read_state(dev, ring, &st->state))) return rc;
  if ((rc = rd(dev, VTM_RING_REG(ring, VTM_RR_CONS), &st->cons))) return rc;
  if ((rc = rd(dev, VTM_RING_REG(ring, VTM_RR_ERR_CODE), &st->err_code))) return rc;
  if ((rc = rd(dev, VTM_RING_REG(ring, VTM_RR_ERR_ADDR_LO), &lo))) return rc;
  if ((rc = rd(dev, VTM_RING_REG(ring, VTM_RR_ERR_ADDR_HI), &hi))) return rc;
  if ((rc = rd(dev, VTM_RING_REG(ring, VTM_RR_DONE_COUNT), &st->done_count))) return rc;
  st->cons &= VTM_RING_IDX_MASK;
  st->err_code &= VTM_ST_CODE_MASK;
  st->err_addr = ((uint64_t)(hi & 0xFFu) << 32) | lo;
  return VTM_OK;
}

int vtm_job_status(vtm_dev_t *dev, unsigned ring, uint32_t idx, uint32_t *status_word) {
  uint8_t b[4];
  vtm_ring_t *r;
  if (!dev || !status_word || !ring_ok(dev, ring) || !dev->ops.mem_read) return VTM_E_ARG;
  r = &dev->ring[ring];
  if (idx >= r->size) return VTM_E_ARG;
  if (dev->ops.mem_read(dev->ops.ctx,
                        r->base + (uint64_t)idx * VTM_DESC_BYTES + 4u * VTM_DW_STATUS, b, 4))
    return VTM_E_BUS;
  *status_word = (uint32_t)b[0] | ((uint32_t)b[1] << 8) | ((uint32_t)b[2] << 16) |
                 ((uint32_t)b[3] << 24);
  return VTM_OK;
}

int vtm_wait_poll(vtm_dev_t *dev, unsigned ring, unsigned max_polls) {
  uint32_t dc, state;
  unsigned n;
  int rc;
  if (!dev || !ring_ok(dev, ring)) return VTM_E_ARG;
  for (n = 0; n < max_polls; n++) {
    if ((rc = rd(dev, VTM_RING_REG(ring, VTM_RR_DONE_COUNT), &dc))) return rc;
    if (all_done(&dev->ring[ring], dc)) return VTM_OK;
    if ((rc = read_state(dev, ring, &state))) return rc;
    if (state == VTM_RING_HALTED || state == VTM_RING_STOPPED) {
      /* Jobs may have completed between the two reads. */
      if ((rc = rd(dev, VTM_RING_REG(ring, VTM_RR_DONE_COUNT), &dc))) return rc;
      return all_done(&dev->ring[ring], dc) ? VTM_OK : VTM_E_HALTED;
    }
  }
  return VTM_E_TIMEOUT;
}

/* Reads a W1C register and writes the value back when it is not zero. */
static int read_clear(vtm_dev_t *dev, uint32_t off, uint32_t *v) {
  int rc = rd(dev, off, v);
  if (rc != VTM_OK || *v == 0) return rc;
  return wr(dev, off, *v);
}

int vtm_irq_service(vtm_dev_t *dev, uint32_t *irq_status, uint32_t *ring_done,
                    uint32_t *ring_err) {
  uint32_t s, d, e;
  int rc;
  if (!dev) return VTM_E_ARG;
  if ((rc = read_clear(dev, VTM_REG_IRQ_STATUS, &s))) return rc;
  if ((rc = read_clear(dev, VTM_REG_RING_DONE, &d))) return rc;
  if ((rc = read_clear(dev, VTM_REG_RING_ERR, &e))) return rc;
  dev->irq_pending_done |= d;
  dev->irq_pending_err |= e;
  if (irq_status) *irq_status = s;
  if (ring_done) *ring_done = d;
  if (ring_err) *ring_err = e;
  return VTM_OK;
}

int vtm_wait_irq(vtm_dev_t *dev, unsigned ring, unsigned max_polls) {
  const uint32_t bit = 1u << ring;
  uint32_t dc, state;
  unsigned n;
  int rc;
  if (!dev || !ring_ok(dev, ring)) return VTM_E_ARG;
  for (n = 0; n < max_polls; n++) {
    if ((rc = vtm_irq_service(dev, NULL, NULL, NULL))) return rc;
    if (!((dev->irq_pending_done | dev->irq_pending_err) & bit)) continue;
    dev->irq_pending_done &= ~bit;
    if ((rc = rd(dev, VTM_RING_REG(ring, VTM_RR_DONE_COUNT), &dc))) return rc;
    if (all_done(&dev->ring[ring], dc)) {
      dev->irq_pending_err &= ~bit;
      return VTM_OK;
    }
    if (dev->irq_pending_err & bit) {
      dev->irq_pending_err &= ~bit;
      if ((rc = read_state(dev, ring, &state))) return rc;
      if (state == VTM_RING_HALTED || state == VTM_RING_STOPPED) return VTM_E_HALTED;
    }
  }
  return VTM_E_TIMEOUT;
}

static int poll_state(vtm_dev_t *dev, unsigned ring, unsigned max_polls, uint32_t *state) {
  unsigned n;
  int rc;
  for (n = 0; n < max_polls; n++) {
    if ((rc = read_state(dev, ring, state))) return rc;
    if (*state == VTM_RING_STOPPED || *state == VTM_RING_HALTED) return VTM_OK;
  }
  return VTM_E_TIMEOUT;
}

int vtm_ring_drain(vtm_dev_t *dev, unsigned ring, unsigned max_polls) {
  uint32_t state;
  int rc;
  if (!dev || !ring_ok(dev, ring)) return VTM_E_ARG;
  if ((rc = read_state(dev, ring, &state))) return rc;
  if (state == VTM_RING_IDLE) return VTM_E_STATE;
  if (state == VTM_RING_RUNNING) {
    if ((rc = wr(dev, VTM_RING_REG(ring, VTM_RR_CTRL),
                 ring_ctrl_value(&dev->ring[ring], VTM_RCTRL_DRAIN))))
      return rc;
  }
  if (state != VTM_RING_STOPPED && state != VTM_RING_HALTED) {
    if ((rc = poll_state(dev, ring, max_polls, &state))) return rc;
  }
  return state == VTM_RING_STOPPED ? VTM_OK : VTM_E_HALTED;
}

int vtm_ring_abort(vtm_dev_t *dev, unsigned ring, unsigned max_polls) {
  uint32_t state, e;
  int rc;
  if (!dev || !ring_ok(dev, ring)) return VTM_E_ARG;
  if ((rc = read_state(dev, ring, &state))) return rc;
  if (state == VTM_RING_IDLE) return VTM_E_STATE;
  if (state == VTM_RING_STOPPED) return VTM_OK;
  if (state == VTM_RING_HALTED) return VTM_E_HALTED;
  if (state != VTM_RING_ABORTING) {
    if ((rc = wr(dev, VTM_RING_REG(ring, VTM_RR_CTRL),
                 ring_ctrl_value(&dev->ring[ring], VTM_RCTRL_ABORT))))
      return rc;
  }
  if ((rc = poll_state(dev, ring, max_polls, &state))) return rc;
  if (state != VTM_RING_STOPPED) return VTM_E_HALTED;
  /* The abort raised JOB_ERR and RING_ERR bit r: clear them; other rings' error bits that are
   * still set stay pending for the caller. */
  if ((rc = wr(dev, VTM_REG_IRQ_STATUS, VTM_IRQ_JOB_ERR))) return rc;
  if ((rc = wr(dev, VTM_REG_RING_ERR, 1u << ring))) return rc;
  if ((rc = rd(dev, VTM_REG_RING_ERR, &e))) return rc;
  dev->irq_pending_err |= e & ~(1u << ring);
  dev->irq_pending_err &= ~(1u << ring);
  return VTM_OK;
}

int vtm_ring_restart(vtm_dev_t *dev, unsigned ring) {
  uint32_t state;
  int rc;
  if (!dev || !ring_ok(dev, ring)) return VTM_E_ARG;
  if ((rc = read_state(dev, ring, &state))) return rc;
  if (state != VTM_RING_STOPPED && state != VTM_RING_HALTED) return VTM_E_STATE;
  dev->ring[ring].enable = 1;
  return wr(dev, VTM_RING_REG(ring, VTM_RR_CTRL), ring_ctrl_value(&dev->ring[ring], 0));
}

/* ---- Performance counters ----------------------------------------------------------------- */

int vtm_cnt_built(const vtm_dev_t *dev, unsigned idx) {
  unsigned off;
  if (idx < VTM_CNT_ENGINE_BASE) return idx <= VTM_CNT_JM_DESCS;
  if (idx < VTM_CNT_LANE_BASE) {
    off = idx - VTM_CNT_ENGINE_BASE;
    return off / VTM_CNT_ENGINE_STRIDE < dev->num_qr && off % VTM_CNT_ENGINE_STRIDE < VTM_CNT_E_NUM;
  }
  if (idx < VTM_CNT_RING_BASE) {
    off = idx - VTM_CNT_LANE_BASE;
    return off / VTM_CNT_LANE_STRIDE < dev->num_lanes && off % VTM_CNT_LANE_STRIDE < VTM_CNT_L_NUM;
  }
  if (idx < VTM_CNT_NUM) {
    off = idx - VTM_CNT_RING_BASE;
    return off / VTM_CNT_RING_STRIDE < dev->num_rings && off % VTM_CNT_RING_STRIDE < VTM_CNT_R_NUM;
  }
  return 0;
}

int vtm_cnt_ctrl(vtm_dev_t *dev, int run, int clear) {
  if (!dev) return VTM_E_ARG;
  return wr(dev, VTM_REG_CNT_CTRL,
            (run ? 1u << VTM_CNT_CTRL_RUN_BIT : 0u) | (clear ? 1u << VTM_CNT_CTRL_CLEAR_BIT : 0u));
}

int vtm_cnt_read(vtm_dev_t *dev, unsigned idx, uint32_t *value) {
  if (!dev || !value || !vtm_cnt_built(dev, idx)) return VTM_E_ARG;
  return rd(dev, VTM_CNT_REG(idx), value);
}

int vtm_cnt_write(vtm_dev_t *dev, unsigned idx, uint32_t value) {
  if (!dev || !vtm_cnt_built(dev, idx)) return VTM_E_ARG;
  return wr(dev, VTM_CNT_REG(idx), value);
}

int vtm_cnt_snapshot(vtm_dev_t *dev, const unsigned *idx, unsigned n, uint32_t *values) {
  unsigned i;
  int rc;
  if (!dev || (n && (!idx || !values))) return VTM_E_ARG;
  for (i = 0; i < n; i++) {
    if (!vtm_cnt_built(dev, idx[i])) return VTM_E_ARG;
  }
  if ((rc = vtm_cnt_ctrl(dev, 0, 0))) return rc;
  for (i = 0; i < n; i++) {
    if ((rc = rd(dev, VTM_CNT_REG(idx[i]), &values[i]))) return rc;
  }
  return VTM_OK;
}

int vtm_cnt_ovf_service(vtm_dev_t *dev, uint32_t ovf[VTM_CNT_OVF_REGS]) {
  unsigned i;
  int rc;
  if (!dev || !ovf) return VTM_E_ARG;
  for (i = 0; i < VTM_CNT_OVF_REGS; i++) {
    if ((rc = rd(dev, VTM_REG_CNT_OVF0 + 4u * i, &ovf[i]))) return rc;
    if (ovf[i] && (rc = wr(dev, VTM_REG_CNT_OVF0 + 4u * i, ovf[i]))) return rc;
  }
  return wr(dev, VTM_REG_IRQ_STATUS, VTM_IRQ_CNT_OVF);
}

/* ---- Trace -------------------------------------------------------------------------------- */

static uint32_t trace_ctrl(int en, int wrap, int clear) {
  return (en ? 1u << VTM_TRC_CTRL_EN_BIT : 0u) | (wrap ? 1u << VTM_TRC_CTRL_WRAP_BIT : 0u) |
         (clear ? 1u << VTM_TRC_CTRL_CLEAR_BIT : 0u);
}

int vtm_trace_start(vtm_dev_t *dev, int wrap, uint32_t filter) {
  int rc;
  if (!dev || (filter & 0xFF000000u)) return VTM_E_ARG;
  if ((rc = wr(dev, VTM_REG_TRACE_FILTER, filter))) return rc;
  return wr(dev, VTM_REG_TRACE_CTRL, trace_ctrl(1, wrap, 1));
}

int vtm_trace_read(vtm_dev_t *dev, vtm_trace_entry_t *e, unsigned max, unsigned *n,
                   uint32_t *dropped) {
  uint32_t ctrl, status, count, wptr, drop, d0, d1, d2;
  unsigned i;
  int rc;
  if (!dev || !n || (max && !e)) return VTM_E_ARG;
  *n = 0;
  if ((rc = rd(dev, VTM_REG_TRACE_CTRL, &ctrl))) return rc;
  if ((rc = wr(dev, VTM_REG_TRACE_CTRL, ctrl & (1u << VTM_TRC_CTRL_WRAP_BIT)))) return rc;
  if ((rc = rd(dev, VTM_REG_TRACE_STATUS, &status))) return rc;
  if ((rc = rd(dev, VTM_REG_TRACE_COUNT, &count))) return rc;
  if ((rc = rd(dev, VTM_REG_TRACE_WPTR, &wptr))) return rc;
  if ((rc = rd(dev, VTM_REG_TRACE_DROPPED, &drop))) return rc;
  if (dropped) *dropped = drop;
  if ((rc = wr(dev, VTM_REG_TRACE_RPTR,
               (status & (1u << VTM_TRC_STATUS_WRAPPED_BIT)) ? wptr : 0u)))
    return rc;
  for (i = 0; i < count && i < max; i++) {
    if ((rc = rd(dev, VTM_REG_TRACE_DATA0, &d0))) return rc;
    if ((rc = rd(dev, VTM_REG_TRACE_DATA1, &d1))) return rc;
    if ((rc = rd(dev, VTM_REG_TRACE_DATA2, &d2))) return rc;
    e[i].time = d0;
    e[i].kind = VTM_GET(d1, 3, VTM_TRC_D1_KIND_LSB);
    e[i].ring = VTM_GET(d1, 6, VTM_TRC_D1_RING_LSB);
    e[i].engine = VTM_GET(d1, VTM_TRC_D1_ENGINE_BIT, VTM_TRC_D1_ENGINE_BIT);
    e[i].tag = VTM_GET(d1, 31, VTM_TRC_D1_TAG_LSB);
    e[i].arg = VTM_GET(d2, VTM_TRC_ARG_W - 1, 0);
    *n = i + 1;
  }
  return VTM_OK;
}

/* ---- Capture ------------------------------------------------------------------------------ */

int vtm_capture_arm(vtm_dev_t *dev, unsigned ring, uint32_t tag, uint32_t vec) {
  int rc;
  if (!dev || !ring_ok(dev, ring) || tag > 0xFFFFu || vec > VTM_VCOUNT_MAX) return VTM_E_ARG;
  if ((rc = wr(dev, VTM_REG_CAP_RING, ring))) return rc;
  if ((rc = wr(dev, VTM_REG_CAP_TAG, tag))) return rc;
  if ((rc = wr(dev, VTM_REG_CAP_VEC, vec))) return rc;
  return wr(dev, VTM_REG_CAP_CTRL, 1u << VTM_CAP_CTRL_ARM_BIT);
}

int vtm_capture_read(vtm_dev_t *dev, vtm_capture_t *c) {
  unsigned i, j;
  int rc;
  if (!dev || !c) return VTM_E_ARG;
  for (i = 0; i < 16; i++) {
    c->surv_ped[i] = 0;
    c->surv_sym[i][0] = 0;
    c->surv_sym[i][1] = 0;
  }
  if ((rc = rd(dev, VTM_REG_CAP_STATUS, &c->status))) return rc;
  if (!(c->status & (1u << VTM_CAP_STATUS_DONE_BIT))) return VTM_E_STATE;
  if ((rc = rd(dev, VTM_REG_CAP_PARAMS, &c->params))) return rc;
  if ((rc = rd(dev, VTM_REG_CAP_COUNTS, &c->counts))) return rc;
  if ((rc = rd(dev, VTM_REG_CAP_SEQ, &c->seq))) return rc;
  for (i = 0; i < 4; i++) {
    for (j = 0; j < 4; j++) {
      if ((rc = rd(dev, VTM_CAP_R_REG(i, j), &c->r[i][j]))) return rc;
    }
  }
  for (i = 0; i < 4; i++) {
    if ((rc = rd(dev, VTM_CAP_Z_REG(i), &c->z[i]))) return rc;
  }
  for (i = 0; i < VTM_CAP_LLR_WORDS; i++) {
    if ((rc = rd(dev, VTM_CAP_LLR_REG(i), &c->llr[i]))) return rc;
  }
  for (i = 0; i < dev->k_max && i < 16; i++) {
    if ((rc = rd(dev, VTM_CAP_SURV_PED_REG(i), &c->surv_ped[i]))) return rc;
    if ((rc = rd(dev, VTM_CAP_SURV_SYM_REG(i, 0), &c->surv_sym[i][0]))) return rc;
    if ((rc = rd(dev, VTM_CAP_SURV_SYM_REG(i, 1), &c->surv_sym[i][1]))) return rc;
  }
  return VTM_OK;
}
