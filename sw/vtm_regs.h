/* vtm_regs.h: register map, descriptor layout and encodings of the Vantage-MIMO receive block.
 * Written by hand from the specification, chapters "Registers" and "Descriptors and rings".
 * All offsets are byte offsets in the 4 KB APB window; all registers are 32 bits.
 */
#ifndef VTM_REGS_H
#define VTM_REGS_H

#include <stdint.h>

/* ---- Identification values ---------------------------------------------------------------- */
#define VTM_ID_VALUE        0x56544D31u /* "VTM1" */
#define VTM_VERSION_VALUE   0x00010000u

/* ---- Global registers --------------------------------------------------------------------- */
#define VTM_REG_ID          0x000u /* RO */
#define VTM_REG_VERSION     0x004u /* RO */
#define VTM_REG_CONFIG      0x008u /* RO */
#define VTM_REG_CONFIG2     0x00Cu /* RO */
#define VTM_REG_CTRL        0x010u /* RW */
#define VTM_REG_AXI_ATTR    0x014u /* RW */
#define VTM_REG_IRQ_STATUS  0x020u /* W1C */
#define VTM_REG_IRQ_ENABLE  0x024u /* RW */
#define VTM_REG_RING_DONE   0x028u /* W1C, bit r = ring r */
#define VTM_REG_RING_ERR    0x02Cu /* W1C, bit r = ring r */

/* Debug windows: performance counters, trace, capture (chapter "Registers"). */
#define VTM_REG_CNT_BASE    0x400u
#define VTM_REG_TRACE_BASE  0x800u
#define VTM_REG_CAP_BASE    0xC00u

/* ---- Field macros: VTM_GET(value, msb, lsb) extracts a field, VTM_PUT(x, msb, lsb) sets it - */
#define VTM_MASK(msb, lsb)  ((0xFFFFFFFFu >> (31u - (msb))) & ~((1u << (lsb)) - 1u))
#define VTM_GET(v, msb, lsb) (((uint32_t)(v) & VTM_MASK(msb, lsb)) >> (lsb))
#define VTM_PUT(x, msb, lsb) (((uint32_t)(x) << (lsb)) & VTM_MASK(msb, lsb))

/* CONFIG fields */
#define VTM_CONFIG_NUM_QR_LSB      0
#define VTM_CONFIG_NUM_QR_MSB      3
#define VTM_CONFIG_NUM_LANES_LSB   4
#define VTM_CONFIG_NUM_LANES_MSB   7
#define VTM_CONFIG_K_MAX_LSB       8
#define VTM_CONFIG_K_MAX_MSB       12
#define VTM_CONFIG_MOD_MAX_LSB     13
#define VTM_CONFIG_MOD_MAX_MSB     14
#define VTM_CONFIG_NUM_RINGS_LSB   16
#define VTM_CONFIG_NUM_RINGS_MSB   19
#define VTM_CONFIG_AXI_BYTES_LSB   20 /* log2(AXI_DW / 8) */
#define VTM_CONFIG_AXI_BYTES_MSB   23
#define VTM_CONFIG_TRACE_LSB       24 /* log2(TRACE_DEPTH) */
#define VTM_CONFIG_TRACE_MSB       31
/* CONFIG2 fields */
#define VTM_CONFIG2_REORDER_LSB    0
#define VTM_CONFIG2_REORDER_MSB    7

/* CTRL fields */
#define VTM_REG_CTRL_LLR_INV_BIT   0u
#define VTM_REG_CTRL_CG_DIS_BIT    1u /* 1: coarse clock gating off */
#define VTM_CTRL_LLR_INV           (1u << VTM_REG_CTRL_LLR_INV_BIT)
#define VTM_CTRL_CG_DIS            (1u << VTM_REG_CTRL_CG_DIS_BIT)

/* AXI_ATTR fields */
#define VTM_AXI_ATTR_ARCACHE_LSB   0
#define VTM_AXI_ATTR_ARCACHE_MSB   3
#define VTM_AXI_ATTR_ARPROT_LSB    4
#define VTM_AXI_ATTR_ARPROT_MSB    6
#define VTM_AXI_ATTR_AWCACHE_LSB   8
#define VTM_AXI_ATTR_AWCACHE_MSB   11
#define VTM_AXI_ATTR_AWPROT_LSB    12
#define VTM_AXI_ATTR_AWPROT_MSB    14
#define VTM_AXI_ATTR_RESET         0x00000303u

/* IRQ_STATUS / IRQ_ENABLE bits */
#define VTM_IRQ_JOB_DONE           (1u << 0)
#define VTM_IRQ_JOB_ERR            (1u << 1)
#define VTM_IRQ_CNT_OVF            (1u << 2)
#define VTM_IRQ_TRACE_FULL         (1u << 3)
#define VTM_IRQ_ALL                0x0000000Fu

/* ---- Ring registers: ring r at VTM_RING_REG(r, VTM_RR_x) ------------------------------------ */
#define VTM_REG_RING_BASE0  0x100u
#define VTM_RING_STRIDE     0x40u
#define VTM_RING_REG(r, off) (VTM_REG_RING_BASE0 + (uint32_t)(r) * VTM_RING_STRIDE + (off))

#define VTM_RR_BASE_LO      0x00u /* RW while IDLE/STOPPED/HALTED: base bits 31:6 in [31:6] */
#define VTM_RR_BASE_HI      0x04u /* RW while IDLE/STOPPED/HALTED: base bits 39:32 in [7:0] */
#define VTM_RR_SIZE         0x08u /* RW while IDLE/STOPPED/HALTED: 2..65535; clears PROD, CONS */
#define VTM_RR_PROD         0x0Cu /* RW: producer index (doorbell), below SIZE */
#define VTM_RR_CONS         0x10u /* RO: consumer index */
#define VTM_RR_CTRL         0x14u /* RW and W1P */
#define VTM_RR_STATE        0x18u /* RO */
#define VTM_RR_ERR_CODE     0x1Cu /* RO */
#define VTM_RR_ERR_ADDR_LO  0x20u /* RO */
#define VTM_RR_ERR_ADDR_HI  0x24u /* RO */
#define VTM_RR_DONE_COUNT   0x28u /* RO */
#define VTM_RR_BW_RATE      0x2Cu /* RW: [16:0] rate Q1.16 beats per cycle, [31] enable */
#define VTM_RR_BW_BURST     0x30u /* RW: [15:0] bucket cap in beats, BW_BURST_MIN..65535 */
#define VTM_RR_BW_LEVEL     0x34u /* RO: token level, Q16.16 beats */

#define VTM_RING_BASE_LO_MASK      0xFFFFFFC0u
#define VTM_RING_BASE_HI_MASK      0x000000FFu
#define VTM_RING_IDX_MASK          0x0000FFFFu
#define VTM_RING_SIZE_MIN          2u
#define VTM_RING_SIZE_MAX          65535u

/* Ring CTRL fields */
#define VTM_RCTRL_ENABLE           (1u << 0)
#define VTM_RCTRL_DRAIN            (1u << 1) /* W1P */
#define VTM_RCTRL_ABORT            (1u << 2) /* W1P */
#define VTM_RCTRL_STEP_MODE        (1u << 3)
#define VTM_RCTRL_STEP             (1u << 4) /* W1P */
#define VTM_RCTRL_WEIGHT_LSB       8
#define VTM_RCTRL_WEIGHT_MSB       11

/* Bandwidth regulation: BW_RATE, BW_BURST, BW_LEVEL */
#define VTM_RR_BW_RATE_EN_BIT      31u
#define VTM_BW_RATE_EN             (1u << VTM_RR_BW_RATE_EN_BIT)
#define VTM_BW_FRAC_W              16u /* fraction bits of RATE and LEVEL */
#define VTM_BW_RATE_W              17u
#define VTM_BW_BURST_W             16u
#define VTM_BW_LEVEL_W             32u
#define VTM_BW_RATE_MAX            0x10000u /* 1.0 beat per cycle */
#define VTM_BW_BURST_MIN           64u
#define VTM_BW_BURST_RESET         64u
#define VTM_BW_COST_W              7u

/* Ring states (STATE [2:0]) */
#define VTM_RING_IDLE              0u
#define VTM_RING_RUNNING           1u
#define VTM_RING_DRAINING          2u
#define VTM_RING_ABORTING          3u
#define VTM_RING_STOPPED           4u
#define VTM_RING_HALTED            5u
#define VTM_RING_STATE_MASK        0x7u

/* ---- Performance counters (window 0x400 - 0x7FF) ----------------------------------------- */
#define VTM_REG_CNT_CTRL             0x400u /* [0] run, [1] clear (W1P) */
#define VTM_REG_CNT_OVF0             0x410u /* overflow flags 0..31, W1C */
#define VTM_REG_CNT_OVF1             0x414u /* overflow flags 32..63, W1C */
#define VTM_REG_CNT_OVF2             0x418u /* overflow flags 64..87, W1C */
#define VTM_REG_CNT0                 0x500u /* counter 0; counters are RW (preload) */
#define VTM_CNT_CTRL_RUN_BIT         0u
#define VTM_CNT_CTRL_CLEAR_BIT       1u
#define VTM_CNT_WIDTH                32u
#define VTM_CNT_NUM                  88u /* counter indices 0 .. CNT_NUM-1 */
#define VTM_CNT_OVF_REGS             3u
/* Global counter indices */
#define VTM_CNT_CYCLES               0u /* cycles while running */
#define VTM_CNT_RD_BEATS             1u /* AXI R beats taken */
#define VTM_CNT_WR_BEATS             2u /* AXI W beats taken */
#define VTM_CNT_RD_BUSY              3u /* a read burst outstanding or ARVALID */
#define VTM_CNT_RD_NO_ID             4u /* every read ID outstanding */
#define VTM_CNT_RD_AR_STALL          5u /* ARVALID and not ARREADY */
#define VTM_CNT_WR_BUSY              6u /* a write burst outstanding, AWVALID or WVALID */
#define VTM_CNT_WR_NO_ID             7u /* every write ID outstanding */
#define VTM_CNT_WR_AW_STALL          8u /* AWVALID and not AWREADY */
#define VTM_CNT_WR_W_STALL           9u /* WVALID and not WREADY */
#define VTM_CNT_DIST_BUSY            10u /* a vector sent to a lane */
#define VTM_CNT_DIST_NO_CREDIT       11u /* a vector waits, no lane credit */
#define VTM_CNT_DIST_NO_SLOT         12u /* a vector waits, no reorder slot */
#define VTM_CNT_JM_TILES             13u /* tile commands dispatched */
#define VTM_CNT_JM_DESCS             14u /* descriptors fetched */
/* Counters of QR engine e and lane l; global counters are indices 0 .. 15. */
#define VTM_CNT_ENGINE_BASE          16u
#define VTM_CNT_ENGINE_STRIDE        16u
#define VTM_CNT_E_TB_BUSY            0u /* the tile buffer holds a tile */
#define VTM_CNT_E_TB_STARVED         1u /* it holds a tile and offers no element */
#define VTM_CNT_E_QR_BUSY            2u /* the engine holds a tile */
#define VTM_CNT_E_QR_STARVED         3u /* engine ready, tile buffer has a tile, no element */
#define VTM_CNT_E_QR_BLK_DIST        4u /* output valid, distributor not ready */
#define VTM_CNT_E_QR_BLK_DIR         5u /* direction record valid, store not ready */
#define VTM_CNT_E_REP_BUSY           6u /* the replay holds a vector */
#define VTM_CNT_E_REP_STARVED        7u /* replay ready, no y vector offered */
#define VTM_CNT_E_REP_BLOCKED        8u /* replay output valid, distributor not ready */
#define VTM_CNT_E_QR_TILES           9u /* tiles the engine delivered */
#define VTM_CNT_E_GATED              10u /* engine and replay clock gated off */
#define VTM_CNT_E_NUM                11u
#define VTM_CNT_LANE_BASE            48u
#define VTM_CNT_LANE_STRIDE          8u
#define VTM_CNT_L_BUSY               0u /* the lane holds a vector */
#define VTM_CNT_L_STARVED            1u /* first stage ready, input FIFO empty */
#define VTM_CNT_L_BLOCKED            2u /* output valid, reorder not ready */
#define VTM_CNT_L_DP_HOLD            3u /* a level stage held by the discarded-path unit */
#define VTM_CNT_L_VECTORS            4u /* vectors delivered */
#define VTM_CNT_L_DP_USED            5u /* sum of vtm_lane_out_t.dp_used */
#define VTM_CNT_L_RELAXED            6u /* sum of vtm_lane_out_t.relaxed_fills */
#define VTM_CNT_L_GATED              7u /* lane clock gated off */
#define VTM_CNT_L_NUM                8u
#define VTM_CNT_RING_BASE            80u
#define VTM_CNT_RING_STRIDE          1u
#define VTM_CNT_R_THROTTLED          0u /* ring has work and too few tokens */
#define VTM_CNT_R_NUM                1u

/* ---- Trace (window 0x800 - 0xBFF) ------------------------------------------------------------ */
#define VTM_REG_TRACE_CTRL           0x800u /* [0] enable [1] wrap [2] clear */
#define VTM_REG_TRACE_FILTER         0x804u /* [15:0] kinds, [23:16] rings */
#define VTM_REG_TRACE_STATUS         0x808u /* [0] full [1] wrapped */
#define VTM_REG_TRACE_WPTR           0x80Cu /* next entry written */
#define VTM_REG_TRACE_COUNT          0x810u /* entries stored */
#define VTM_REG_TRACE_DROPPED        0x814u /* events lost, saturating */
#define VTM_REG_TRACE_RPTR           0x818u /* entry shown in DATA0..2 */
#define VTM_REG_TRACE_DATA0          0x820u /* timestamp */
#define VTM_REG_TRACE_DATA1          0x824u /* kind, ring, engine, job tag */
#define VTM_REG_TRACE_DATA2          0x828u /* argument; a read advances RPTR */
#define VTM_TRC_CTRL_EN_BIT          0u
#define VTM_TRC_CTRL_WRAP_BIT        1u
#define VTM_TRC_CTRL_CLEAR_BIT       2u
#define VTM_TRC_FILTER_KIND_LSB      0u
#define VTM_TRC_FILTER_RING_LSB      16u
#define VTM_TRC_FILTER_RESET         0x00FF01FFu
#define VTM_TRC_STATUS_FULL_BIT      0u
#define VTM_TRC_STATUS_WRAPPED_BIT   1u
#define VTM_TRC_D1_KIND_LSB          0u /* [3:0] */
#define VTM_TRC_D1_RING_LSB          4u /* [6:4] */
#define VTM_TRC_D1_ENGINE_BIT        7u
#define VTM_TRC_D1_TAG_LSB           16u /* [31:16] job tag bits 15:0 */
#define VTM_TRC_ARG_W                20u /* DATA2 [19:0] */
#define VTM_TRC_TAG_W                16u
/* Trace event kinds (TRACE_DATA1 [3:0]) */
#define VTM_TRC_KIND_DESC            0u
#define VTM_TRC_KIND_START           1u
#define VTM_TRC_KIND_TILE            2u
#define VTM_TRC_KIND_QR_DONE         3u
#define VTM_TRC_KIND_REP_DONE        4u
#define VTM_TRC_KIND_DONE            5u
#define VTM_TRC_KIND_ERROR           6u
#define VTM_TRC_KIND_ABORT           7u
#define VTM_TRC_KIND_STATE           8u
#define VTM_TRC_KIND_THROTTLE        9u /* argument [0]: 1 entered, 0 left */
#define VTM_TRC_ARG_THR_IN_BIT       0u

/* ---- Capture (window 0xC00 - 0xFFF) ---------------------------------------------------------- */
#define VTM_REG_CAP_CTRL             0xC00u /* [0] arm (W1P), [1] disarm (W1P) */
#define VTM_REG_CAP_STATUS           0xC04u /* armed, pending, done, killed, lane */
#define VTM_REG_CAP_RING             0xC08u /* [2:0] ring to match */
#define VTM_REG_CAP_TAG              0xC0Cu /* [15:0] job tag to match */
#define VTM_REG_CAP_VEC              0xC10u /* [19:0] vector index to match */
#define VTM_REG_CAP_PARAMS           0xC14u /* sizes, descriptor word 0 layout */
#define VTM_REG_CAP_COUNTS           0xC18u /* [7:0] dp_used [15:8] relaxed */
#define VTM_REG_CAP_SEQ              0xC1Cu /* [15:0] sequence number */
#define VTM_REG_CAP_R0               0xC40u /* R[i][j] at + 16 i + 4 j */
#define VTM_REG_CAP_Z0               0xC80u /* z[i] at + 4 i */
#define VTM_REG_CAP_LLR0             0xCC0u /* LLR bytes 4w .. 4w+3 at + 4 w */
#define VTM_REG_CAP_SURV0            0xD00u /* survivor e at + CAP_SURV_STRIDE e */
#define VTM_CAP_SURV_STRIDE          16u /* + 0 PED, + 4 layers 0-1, + 8 layers 2-3 */
#define VTM_CAP_CTRL_ARM_BIT         0u
#define VTM_CAP_CTRL_DISARM_BIT      1u
#define VTM_CAP_STATUS_ARMED_BIT     0u
#define VTM_CAP_STATUS_PENDING_BIT   1u
#define VTM_CAP_STATUS_DONE_BIT      2u
#define VTM_CAP_STATUS_KILLED_BIT    3u
#define VTM_CAP_STATUS_LANE_LSB      4u /* [5:4] */
#define VTM_CAP_LLR_WORDS            8u

/* Helpers */
#define VTM_CNT_REG(i)              (VTM_REG_CNT0 + 4u * (uint32_t)(i))
#define VTM_CNT_ENGINE(e, off) \
  (VTM_CNT_ENGINE_BASE + VTM_CNT_ENGINE_STRIDE * (uint32_t)(e) + (off))
#define VTM_CNT_LANE(l, off) \
  (VTM_CNT_LANE_BASE + VTM_CNT_LANE_STRIDE * (uint32_t)(l) + (off))
#define VTM_CNT_RING(r, off) \
  (VTM_CNT_RING_BASE + VTM_CNT_RING_STRIDE * (uint32_t)(r) + (off))
#define VTM_CNT_OVF_REG(i)          (VTM_REG_CNT_OVF0 + 4u * ((uint32_t)(i) / 32u))
#define VTM_CNT_OVF_BIT(i)          (1u << ((uint32_t)(i) % 32u))
#define VTM_CAP_R_REG(i, j)         (VTM_REG_CAP_R0 + 16u * (uint32_t)(i) + 4u * (uint32_t)(j))
#define VTM_CAP_Z_REG(i)            (VTM_REG_CAP_Z0 + 4u * (uint32_t)(i))
#define VTM_CAP_LLR_REG(w)          (VTM_REG_CAP_LLR0 + 4u * (uint32_t)(w))
#define VTM_CAP_SURV_PED_REG(e)     (VTM_REG_CAP_SURV0 + VTM_CAP_SURV_STRIDE * (uint32_t)(e))
#define VTM_CAP_SURV_SYM_REG(e, h)  (VTM_CAP_SURV_PED_REG(e) + 4u + 4u * (uint32_t)(h))

/* ---- Status codes: descriptor word 14 [3:0] and ring ERR_CODE [3:0] ---------------------- */
#define VTM_ST_PENDING             0u
#define VTM_ST_OK                  1u
#define VTM_ST_BAD_DESC            2u
#define VTM_ST_DESC_ERR            3u
#define VTM_ST_RD_ERR              4u
#define VTM_ST_WR_ERR              5u
#define VTM_ST_ABORTED             6u
#define VTM_ST_CODE_MASK           0xFu
#define VTM_ST_TAG_LSB             16 /* [31:16] job tag bits 15:0 */

/* ---- Constellations (vtm_mod_e) ------------------------------------------------------------ */
#define VTM_MOD_QPSK               0u
#define VTM_MOD_QAM16              1u
#define VTM_MOD_QAM64              2u
#define VTM_MOD_QAM256             3u

/* ---- Descriptor: 64 bytes, sixteen 32-bit little-endian words ----------------------------- */
#define VTM_DESC_BYTES             64u
#define VTM_DESC_WORDS             16u
#define VTM_DW_SIZES               0u
#define VTM_DW_FLAGS               1u
#define VTM_DW_GROUP               2u
#define VTM_DW_COUNT               3u
#define VTM_DW_LLR                 4u
#define VTM_DW_H_BASE              5u
#define VTM_DW_Y_BASE              6u
#define VTM_DW_LLR_BASE            7u
#define VTM_DW_BASE_HI             8u
#define VTM_DW_H_STRIDE            9u
#define VTM_DW_Y_STRIDE            10u
#define VTM_DW_JOB_TAG             11u
#define VTM_DW_RSVD_APRIORI        12u /* must be 0 */
#define VTM_DW_RSVD_PREPROC        13u /* must be 0 */
#define VTM_DW_STATUS              14u
#define VTM_DW_RSVD_15             15u /* must be 0 */

/* Word 0 (SIZES) */
#define VTM_SIZES_NT_LSB           0
#define VTM_SIZES_NT_MSB           2
#define VTM_SIZES_NR_LSB           4
#define VTM_SIZES_NR_MSB           6
#define VTM_SIZES_MOD_LSB          8
#define VTM_SIZES_MOD_MSB          9
#define VTM_SIZES_K_LSB            16
#define VTM_SIZES_K_MSB            20
/* Word 1 (FLAGS) */
#define VTM_FLAG_IRQ_ON_DONE       (1u << 0)
#define VTM_FLAG_STATUS_WB         (1u << 1)
#define VTM_FLAG_CAPTURE           (1u << 2) /* the job's vectors may be captured */
#define VTM_FLAG_SINGLE_STEP       (1u << 3) /* each tile waits for a ring CTRL.STEP */
/* Word 2 (GROUP), word 3 (COUNT) */
#define VTM_GROUP_G_LSB            0
#define VTM_GROUP_G_MSB            12
#define VTM_COUNT_V_LSB            0
#define VTM_COUNT_V_MSB            19
/* Word 4 (LLR) */
#define VTM_LLR_SCALE_LSB          0 /* unsigned Q8.8 */
#define VTM_LLR_SCALE_MSB          15
#define VTM_LLR_CLIP_LSB           16 /* 1..127 */
#define VTM_LLR_CLIP_MSB           22
/* Word 8 (BASE_HI) */
#define VTM_BASE_HI_H_LSB          0
#define VTM_BASE_HI_H_MSB          7
#define VTM_BASE_HI_Y_LSB          8
#define VTM_BASE_HI_Y_MSB          15
#define VTM_BASE_HI_LLR_LSB        16
#define VTM_BASE_HI_LLR_MSB        23

/* ---- Release limits ------------------------------------------------------------------------ */
#define VTM_NT_MAX                 4u
#define VTM_NR_MAX                 4u
#define VTM_K_LIMIT                16u
#define VTM_G_MAX                  4096u
#define VTM_Y_PER_TILE             4u /* y vectors per tile */
#define VTM_VCOUNT_MAX             0xFFFFFu
#define VTM_LLR_CLIP_MAX           127u
#define VTM_ADDR_BITS              40u

#endif /* VTM_REGS_H */
