// vtm_pkg: shared definitions of the Vantage-MIMO receive block.
// Function: fixed maxima of the release, number formats, encodings, register map offsets, the
//   descriptor layout and the packed structs that pass between units.
// Latency: none (package).
// Handshakes: every struct here travels on a valid/ready interface unless its comment names a
//   credit interface or a single-cycle pulse.
// The per-configuration values (number of QR engines, lanes, rings, K_MAX, largest
// constellation, AXI data width, trace and reorder depths) are module parameters of vtm_top;
// the field widths below are sized for the largest shipped configuration so that both share one
// set of structs.
package vtm_pkg;

  // ---------------------------------------------------------------------------------------------
  // Release maxima. NT_MAX and NR_MAX stay parameters: every width below is derived from them.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NT_MAX = 4;  // spatial layers
  localparam int unsigned NR_MAX = 4;  // receive antennas
  localparam int unsigned LEVELS_MAX = 2 * NT_MAX;  // real-valued tree levels
  localparam int unsigned K_LIMIT = 16;  // largest K of any configuration
  localparam int unsigned MBITS_MAX = 8;  // bits per symbol of 256-QAM
  localparam int unsigned LLR_PER_VEC_MAX = NT_MAX * MBITS_MAX;
  localparam int unsigned RINGS_LIMIT = 8;
  localparam int unsigned CTX_PER_RING = 2;  // job contexts per ring
  localparam int unsigned CTX_LIMIT = RINGS_LIMIT * CTX_PER_RING;
  localparam int unsigned QR_LIMIT = 2;
  localparam int unsigned LANES_LIMIT = 4;
  localparam int unsigned Y_PER_TILE = 4;  // y vectors that pass through the QR engine with H

  localparam int unsigned NT_W = $clog2(NT_MAX + 1);
  localparam int unsigned NR_W = $clog2(NR_MAX + 1);
  localparam int unsigned K_W = $clog2(K_LIMIT + 1);
  localparam int unsigned RING_W = $clog2(RINGS_LIMIT);
  localparam int unsigned CTX_W = $clog2(CTX_LIMIT);
  localparam int unsigned QR_IDX_W = (QR_LIMIT > 1) ? $clog2(QR_LIMIT) : 1;
  localparam int unsigned LANE_IDX_W = (LANES_LIMIT > 1) ? $clog2(LANES_LIMIT) : 1;
  localparam int unsigned YT_W = $clog2(Y_PER_TILE + 1);

  // ---------------------------------------------------------------------------------------------
  // Bus parameters.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AXI_AW = 40;
  localparam int unsigned AXI_DW_MAX = 128;
  localparam int unsigned AXI_RD_IDS = 16;
  localparam int unsigned AXI_WR_IDS = 8;
  localparam int unsigned AXI_RID_W = $clog2(AXI_RD_IDS);
  localparam int unsigned AXI_WID_W = $clog2(AXI_WR_IDS);
  localparam int unsigned AXI_BURST_MAX = 16;  // beats
  localparam int unsigned AXI_4KB = 4096;
  localparam int unsigned APB_AW = 12;
  localparam int unsigned APB_DW = 32;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } vtm_axi_resp_e;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // ---------------------------------------------------------------------------------------------
  // Number formats (the specification, section "Memory formats", gives the rationale).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SAMPLE_W = 16;  // H and y in memory: Q4.11 two's complement
  localparam int unsigned SAMPLE_FRAC = 11;
  localparam int unsigned RZ_W = 16;  // R and z from the QR engine to the lanes: Q5.10
  localparam int unsigned RZ_FRAC = 10;
  localparam int unsigned LLR_W = 8;  // LLR byte, two's complement
  localparam int unsigned LLR_SCALE_W = 16;  // descriptor LLR scale, unsigned
  localparam int unsigned LLR_CLIP_W = 7;  // descriptor LLR clip, 1..127

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;  // bits 31:16 in memory
    logic signed [SAMPLE_W-1:0] re;  // bits 15:0 in memory
  } vtm_sample_t;

  typedef struct packed {
    logic signed [RZ_W-1:0] im;
    logic signed [RZ_W-1:0] re;
  } vtm_rz_cplx_t;

  localparam int unsigned SAMPLE_BYTES = 4;

  // R: complex upper triangular, real non-negative diagonal (im = 0), entry [i][j] for j >= i,
  // zero below the diagonal. A job with NT < NT_MAX uses entries [0..NT-1][0..NT-1]; the rest
  // are zero. z: entries 0..NT-1 used, rest zero.
  typedef vtm_rz_cplx_t [NT_MAX-1:0][NT_MAX-1:0] vtm_rmat_t;
  typedef vtm_rz_cplx_t [NT_MAX-1:0] vtm_zvec_t;

  // ---------------------------------------------------------------------------------------------
  // Job sizes and their encodings.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_QAM16  = 2'd1,
    MOD_QAM64  = 2'd2,
    MOD_QAM256 = 2'd3
  } vtm_mod_e;

  // Detection parameters that travel with every tile and vector.
  typedef struct packed {
    logic [NT_W-1:0]        nt;       // 1..NT_MAX
    logic [NR_W-1:0]        nr;       // nt..NR_MAX
    vtm_mod_e               modu;     // constellation
    logic [K_W-1:0]         k;        // 1..K_MAX
    logic [LLR_SCALE_W-1:0] scale;    // LLR scale, unsigned Q8.8
    logic [LLR_CLIP_W-1:0]  clip;     // LLR clip magnitude, 1..127
    logic                   llr_inv;  // invert the LLR sign (global register bit)
  } vtm_det_params_t;

  // ---------------------------------------------------------------------------------------------
  // Descriptor: 64 bytes, sixteen 32-bit words, little endian. Word offsets.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_WORDS = DESC_BYTES / 4;
  localparam int unsigned DW_SIZES = 0;  // [2:0] NT, [6:4] NR, [9:8] constellation, [20:16] K
  localparam int unsigned DW_FLAGS = 1;  // [0] irq on done, [1] status write-back,
                                         // [2] capture, [3] single-step
  localparam int unsigned DW_GROUP = 2;  // [12:0] subcarriers per H (G), 1..4096
  localparam int unsigned DW_COUNT = 3;  // [19:0] vector count, 1..2^20-1
  localparam int unsigned DW_LLR = 4;  // [15:0] LLR scale (Q8.8), [22:16] LLR clip (1..127)
  localparam int unsigned DW_H_BASE = 5;  // H base address bits 31:0
  localparam int unsigned DW_Y_BASE = 6;  // y base address bits 31:0
  localparam int unsigned DW_LLR_BASE = 7;  // LLR base address bits 31:0
  localparam int unsigned DW_BASE_HI = 8;  // [7:0] H, [15:8] y, [23:16] LLR base bits 39:32
  localparam int unsigned DW_H_STRIDE = 9;  // bytes between groups, multiple of 4
  localparam int unsigned DW_Y_STRIDE = 10;  // bytes between y vectors, multiple of 4
  localparam int unsigned DW_JOB_TAG = 11;  // software tag, returned in capture and trace
  localparam int unsigned DW_RSVD_APRIORI = 12;  // reserved: a priori LLR base (next release)
  localparam int unsigned DW_RSVD_PREPROC = 13;  // reserved: MMSE and column ordering
  localparam int unsigned DW_STATUS = 14;  // written back by the block
  localparam int unsigned DW_RSVD_15 = 15;  // reserved, must be zero

  localparam int unsigned G_W = 13;
  localparam int unsigned VCOUNT_W = 20;
  localparam int unsigned G_MAX = 4096;

  // Status codes: descriptor status word bits [3:0], ring error code register.
  typedef enum logic [3:0] {
    ST_PENDING  = 4'd0,  // software writes this before ringing the doorbell
    ST_OK       = 4'd1,
    ST_BAD_DESC = 4'd2,
    ST_DESC_ERR = 4'd3,  // descriptor read returned SLVERR or DECERR
    ST_RD_ERR   = 4'd4,  // H or y read returned SLVERR or DECERR
    ST_WR_ERR   = 4'd5,  // LLR write returned SLVERR or DECERR
    ST_ABORTED  = 4'd6
  } vtm_status_e;

  // ---------------------------------------------------------------------------------------------
  // Ring states (register RING_STATE).
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RING_IDLE     = 3'd0,
    RING_RUNNING  = 3'd1,
    RING_DRAINING = 3'd2,
    RING_ABORTING = 3'd3,
    RING_STOPPED  = 3'd4,
    RING_HALTED   = 3'd5
  } vtm_ring_state_e;

  // ---------------------------------------------------------------------------------------------
  // Register map: byte offsets in the APB window.
  // ---------------------------------------------------------------------------------------------
  localparam logic [APB_AW-1:0] REG_ID = 12'h000;  // read-only identification
  localparam logic [APB_AW-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_AW-1:0] REG_CONFIG = 12'h008;  // shipped configuration, read-only
  localparam logic [APB_AW-1:0] REG_CONFIG2 = 12'h00C;
  localparam logic [APB_AW-1:0] REG_CTRL = 12'h010;  // [0] LLR sign invert, [1] gating off
  localparam logic [APB_AW-1:0] REG_AXI_ATTR = 12'h014;  // ARCACHE, ARPROT, AWCACHE, AWPROT
  localparam logic [APB_AW-1:0] REG_IRQ_STATUS = 12'h020;  // write 1 to clear
  localparam logic [APB_AW-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_AW-1:0] REG_RING_DONE = 12'h028;  // per-ring job-done bits, W1C
  localparam logic [APB_AW-1:0] REG_RING_ERR = 12'h02C;  // per-ring job-error bits, W1C
  localparam logic [APB_AW-1:0] REG_RING_BASE0 = 12'h100;  // first ring's registers
  localparam int unsigned RING_STRIDE = 'h40;
  // Offsets inside one ring's block.
  localparam logic [APB_AW-1:0] RR_BASE_LO = 12'h00;  // ring base bits 31:6 (64-byte aligned)
  localparam logic [APB_AW-1:0] RR_BASE_HI = 12'h04;  // ring base bits 39:32
  localparam logic [APB_AW-1:0] RR_SIZE = 12'h08;  // descriptors in the ring, 2..65535
  localparam logic [APB_AW-1:0] RR_PROD = 12'h0C;  // producer index (doorbell)
  localparam logic [APB_AW-1:0] RR_CONS = 12'h10;  // consumer index, read-only
  localparam logic [APB_AW-1:0] RR_CTRL = 12'h14;  // [0] enable [1] drain [2] abort
                                                   // [3] single-step mode [4] step (W1 pulse)
                                                   // [11:8] weight
  localparam logic [APB_AW-1:0] RR_STATE = 12'h18;  // [2:0] vtm_ring_state_e, read-only
  localparam logic [APB_AW-1:0] RR_ERR_CODE = 12'h1C;  // [3:0] vtm_status_e of the halt
  localparam logic [APB_AW-1:0] RR_ERR_ADDR_LO = 12'h20;
  localparam logic [APB_AW-1:0] RR_ERR_ADDR_HI = 12'h24;
  localparam logic [APB_AW-1:0] RR_DONE_COUNT = 12'h28;  // completed jobs, wraps
  localparam logic [APB_AW-1:0] RR_BW_RATE = 12'h2C;  // [16:0] rate, [31] regulation enable
  localparam logic [APB_AW-1:0] RR_BW_BURST = 12'h30;  // [15:0] bucket cap in beats
  localparam logic [APB_AW-1:0] RR_BW_LEVEL = 12'h34;  // token level, read-only

  // Global CTRL register fields.
  localparam int unsigned REG_CTRL_LLR_INV_BIT = 0;  // invert the LLR sign of jobs started
  localparam int unsigned REG_CTRL_CG_DIS_BIT = 1;  // 1: coarse clock gating off (clocks run)

  // Per-ring bandwidth regulation (specification, chapter "Registers", ring registers BW_RATE,
  // BW_BURST and BW_LEVEL). A token bucket per ring counts AXI data beats: it gains RATE / 2^16
  // beats per core cycle up to BURST beats, and a fetch or tile is charged its beats when it is
  // dispatched. RATE is unsigned Q1.16 beats per cycle, 0 .. BW_RATE_MAX (one beat per cycle);
  // a step of 2^-16 is 0.0015 % of the bus. The level is unsigned Q16.16 beats.
  localparam int unsigned RR_BW_RATE_EN_BIT = 31;
  localparam int unsigned BW_FRAC_W = 16;
  localparam int unsigned BW_RATE_W = 17;  // BW_RATE [16:0]
  localparam int unsigned BW_BURST_W = 16;  // BW_BURST [15:0]
  localparam int unsigned BW_LEVEL_W = 32;  // BW_LEVEL [31:0]: BW_BURST_W + BW_FRAC_W bits
  localparam int unsigned BW_RATE_MAX = 'h10000;  // 1.0 beat per cycle
  // Smallest BURST a write may set: above the cost of the largest item of either
  // configuration (a 64-bit bus tile: 9 H, 12 y, 17 LLR and 1 status beat), so that a full
  // bucket always pays for the next item.
  localparam int unsigned BW_BURST_MIN = 64;
  localparam int unsigned BW_BURST_RESET = 64;
  localparam int unsigned BW_COST_W = 7;  // cost of one item in beats, 0 .. 127

  localparam logic [APB_AW-1:0] REG_CNT_BASE = 12'h400;  // performance counter window
  localparam logic [APB_AW-1:0] REG_TRACE_BASE = 12'h800;  // trace window
  localparam logic [APB_AW-1:0] REG_CAP_BASE = 12'hC00;  // capture window

  // Performance counter window (specification, chapter "Registers", section "Performance
  // counters"). Counter i is at REG_CNT0 + 4 * i; its overflow flag is bit i mod 32 of
  // REG_CNT_OVF0 + 4 * (i / 32).
  localparam logic [APB_AW-1:0] REG_CNT_CTRL = 12'h400;  // [0] run, [1] clear (W1P)
  localparam logic [APB_AW-1:0] REG_CNT_OVF0 = 12'h410;  // overflow flags 0..31, W1C
  localparam logic [APB_AW-1:0] REG_CNT_OVF1 = 12'h414;  // overflow flags 32..63, W1C
  localparam logic [APB_AW-1:0] REG_CNT_OVF2 = 12'h418;  // overflow flags 64..87, W1C
  localparam logic [APB_AW-1:0] REG_CNT0 = 12'h500;  // counter 0; counters are RW (preload)
  localparam int unsigned CNT_CTRL_RUN_BIT = 0;
  localparam int unsigned CNT_CTRL_CLEAR_BIT = 1;
  localparam int unsigned CNT_WIDTH = 32;
  localparam int unsigned CNT_NUM = 88;  // counter indices 0 .. CNT_NUM-1
  localparam int unsigned CNT_OVF_REGS = 3;
  // Global counters.
  localparam int unsigned CNT_CYCLES = 0;  // cycles while running
  localparam int unsigned CNT_RD_BEATS = 1;  // AXI R beats taken
  localparam int unsigned CNT_WR_BEATS = 2;  // AXI W beats taken
  localparam int unsigned CNT_RD_BUSY = 3;  // a read burst outstanding or ARVALID
  localparam int unsigned CNT_RD_NO_ID = 4;  // every read ID outstanding
  localparam int unsigned CNT_RD_AR_STALL = 5;  // ARVALID and not ARREADY
  localparam int unsigned CNT_WR_BUSY = 6;  // a write burst outstanding, AWVALID or WVALID
  localparam int unsigned CNT_WR_NO_ID = 7;  // every write ID outstanding
  localparam int unsigned CNT_WR_AW_STALL = 8;  // AWVALID and not AWREADY
  localparam int unsigned CNT_WR_W_STALL = 9;  // WVALID and not WREADY
  localparam int unsigned CNT_DIST_BUSY = 10;  // a vector sent to a lane
  localparam int unsigned CNT_DIST_NO_CREDIT = 11;  // a vector waits, no lane credit
  localparam int unsigned CNT_DIST_NO_SLOT = 12;  // a vector waits, no reorder slot
  localparam int unsigned CNT_JM_TILES = 13;  // tile commands dispatched
  localparam int unsigned CNT_JM_DESCS = 14;  // descriptors fetched
  // Counters of QR engine e (tile buffer, engine, rotation replay): CNT_ENGINE_BASE +
  // CNT_ENGINE_STRIDE * e + offset.
  localparam int unsigned CNT_ENGINE_BASE = 16;
  localparam int unsigned CNT_ENGINE_STRIDE = 16;
  localparam int unsigned CNT_E_TB_BUSY = 0;  // the tile buffer holds a tile
  localparam int unsigned CNT_E_TB_STARVED = 1;  // it holds a tile and offers no element
  localparam int unsigned CNT_E_QR_BUSY = 2;  // the engine holds a tile
  localparam int unsigned CNT_E_QR_STARVED = 3;  // engine ready, tile buffer holds a tile but
                                                 // offers no element
  localparam int unsigned CNT_E_QR_BLK_DIST = 4;  // output valid, distributor not ready
  localparam int unsigned CNT_E_QR_BLK_DIR = 5;  // direction record valid, store not ready
  localparam int unsigned CNT_E_REP_BUSY = 6;  // the replay holds a vector
  localparam int unsigned CNT_E_REP_STARVED = 7;  // replay ready, no y vector offered
  localparam int unsigned CNT_E_REP_BLOCKED = 8;  // replay output valid, distributor not ready
  localparam int unsigned CNT_E_QR_TILES = 9;  // tiles the engine delivered
  localparam int unsigned CNT_E_GATED = 10;  // the clock of engine and replay is gated off
  localparam int unsigned CNT_E_NUM = 11;
  // Counters of lane l: CNT_LANE_BASE + CNT_LANE_STRIDE * l + offset.
  localparam int unsigned CNT_LANE_BASE = 48;
  localparam int unsigned CNT_LANE_STRIDE = 8;
  localparam int unsigned CNT_L_BUSY = 0;  // the lane holds a vector
  localparam int unsigned CNT_L_STARVED = 1;  // first stage ready, input FIFO empty
  localparam int unsigned CNT_L_BLOCKED = 2;  // output valid, reorder not ready
  localparam int unsigned CNT_L_DP_HOLD = 3;  // a level stage held by the discarded-path unit
  localparam int unsigned CNT_L_VECTORS = 4;  // vectors delivered
  localparam int unsigned CNT_L_DP_USED = 5;  // sum of vtm_lane_out_t.dp_used
  localparam int unsigned CNT_L_RELAXED = 6;  // sum of vtm_lane_out_t.relaxed_fills
  localparam int unsigned CNT_L_GATED = 7;  // the lane's clock is gated off
  localparam int unsigned CNT_L_NUM = 8;
  // Counters of ring r: CNT_RING_BASE + CNT_RING_STRIDE * r + offset.
  localparam int unsigned CNT_RING_BASE = 80;
  localparam int unsigned CNT_RING_STRIDE = 1;
  localparam int unsigned CNT_R_THROTTLED = 0;  // the ring has work and too few tokens for it
  localparam int unsigned CNT_R_NUM = 1;

  // Trace window (specification, chapter "Registers", section "Trace").
  localparam logic [APB_AW-1:0] REG_TRACE_CTRL = 12'h800;  // [0] enable [1] wrap [2] clear
  localparam logic [APB_AW-1:0] REG_TRACE_FILTER = 12'h804;  // [15:0] kinds, [23:16] rings
  localparam logic [APB_AW-1:0] REG_TRACE_STATUS = 12'h808;  // [0] full [1] wrapped
  localparam logic [APB_AW-1:0] REG_TRACE_WPTR = 12'h80C;  // next entry written
  localparam logic [APB_AW-1:0] REG_TRACE_COUNT = 12'h810;  // entries stored
  localparam logic [APB_AW-1:0] REG_TRACE_DROPPED = 12'h814;  // events lost, saturating
  localparam logic [APB_AW-1:0] REG_TRACE_RPTR = 12'h818;  // entry shown in DATA0..2
  localparam logic [APB_AW-1:0] REG_TRACE_DATA0 = 12'h820;  // timestamp
  localparam logic [APB_AW-1:0] REG_TRACE_DATA1 = 12'h824;  // kind, ring, engine, job tag
  localparam logic [APB_AW-1:0] REG_TRACE_DATA2 = 12'h828;  // argument; a read advances RPTR
  localparam int unsigned TRC_CTRL_EN_BIT = 0;
  localparam int unsigned TRC_CTRL_WRAP_BIT = 1;
  localparam int unsigned TRC_CTRL_CLEAR_BIT = 2;
  localparam int unsigned TRC_FILTER_KIND_LSB = 0;
  localparam int unsigned TRC_FILTER_RING_LSB = 16;
  // Reset filter: kinds 0 .. 8 and every ring. THROTTLE (kind 9) is off at reset: a regulated
  // ring enters and leaves the throttled state about once per item, which would fill the trace
  // with its events; software that studies the regulation sets bit 9.
  localparam logic [31:0] TRC_FILTER_RESET = 32'h00FF_01FF;
  localparam int unsigned TRC_STATUS_FULL_BIT = 0;
  localparam int unsigned TRC_STATUS_WRAPPED_BIT = 1;
  localparam int unsigned TRC_D1_KIND_LSB = 0;  // [3:0]
  localparam int unsigned TRC_D1_RING_LSB = 4;  // [6:4]
  localparam int unsigned TRC_D1_ENGINE_BIT = 7;
  localparam int unsigned TRC_D1_TAG_LSB = 16;  // [31:16] job tag bits 15:0
  localparam int unsigned TRC_ARG_W = 20;  // DATA2 [19:0]
  localparam int unsigned TRC_TAG_W = 16;

  // Trace event kinds (TRACE_DATA1 [3:0]); the argument (TRACE_DATA2) of each is in its comment.
  typedef enum logic [3:0] {
    TRC_KIND_DESC     = 4'd0,  // descriptor fetched; argument 0
    TRC_KIND_START    = 4'd1,  // job started; argument: job context
    TRC_KIND_TILE     = 4'd2,  // tile dispatched; argument: first vector index of the tile
    TRC_KIND_QR_DONE  = 4'd3,  // QR engine delivered a tile; argument: first vector index
    TRC_KIND_REP_DONE = 4'd4,  // rotation replay finished a group; argument: first vector index
    TRC_KIND_DONE     = 4'd5,  // job completed with ST_OK; argument: status
    TRC_KIND_ERROR    = 4'd6,  // job completed with an error, or descriptor error; argument: status
    TRC_KIND_ABORT    = 4'd7,  // ring abort accepted; argument 0
    TRC_KIND_STATE    = 4'd8,  // ring state change; argument [2:0] new, [6:4] old state
    TRC_KIND_THROTTLE = 4'd9   // ring entered or left the throttled state; argument [0]:
                               // 1 entered, 0 left
  } vtm_trc_kind_e;
  localparam int unsigned TRC_ARG_THR_IN_BIT = 0;  // THROTTLE argument: 1 entered, 0 left

  // Capture window (specification, chapter "Registers", section "Capture").
  localparam logic [APB_AW-1:0] REG_CAP_CTRL = 12'hC00;  // [0] arm (W1P), [1] disarm (W1P)
  localparam logic [APB_AW-1:0] REG_CAP_STATUS = 12'hC04;  // armed, pending, done, killed, lane
  localparam logic [APB_AW-1:0] REG_CAP_RING = 12'hC08;  // [2:0] ring to match
  localparam logic [APB_AW-1:0] REG_CAP_TAG = 12'hC0C;  // [15:0] job tag to match
  localparam logic [APB_AW-1:0] REG_CAP_VEC = 12'hC10;  // [19:0] vector index to match
  localparam logic [APB_AW-1:0] REG_CAP_PARAMS = 12'hC14;  // sizes, descriptor word 0 layout
  localparam logic [APB_AW-1:0] REG_CAP_COUNTS = 12'hC18;  // [7:0] dp_used [15:8] relaxed
  localparam logic [APB_AW-1:0] REG_CAP_SEQ = 12'hC1C;  // [15:0] sequence number
  localparam logic [APB_AW-1:0] REG_CAP_R0 = 12'hC40;  // R[i][j] at + 16 i + 4 j
  localparam logic [APB_AW-1:0] REG_CAP_Z0 = 12'hC80;  // z[i] at + 4 i
  localparam logic [APB_AW-1:0] REG_CAP_LLR0 = 12'hCC0;  // LLR bytes 4w .. 4w+3 at + 4 w
  localparam logic [APB_AW-1:0] REG_CAP_SURV0 = 12'hD00;  // survivor e at + CAP_SURV_STRIDE e
  localparam int unsigned CAP_SURV_STRIDE = 16;  // + 0 PED, + 4 layers 0-1, + 8 layers 2-3
  localparam int unsigned CAP_CTRL_ARM_BIT = 0;
  localparam int unsigned CAP_CTRL_DISARM_BIT = 1;
  localparam int unsigned CAP_STATUS_ARMED_BIT = 0;
  localparam int unsigned CAP_STATUS_PENDING_BIT = 1;
  localparam int unsigned CAP_STATUS_DONE_BIT = 2;
  localparam int unsigned CAP_STATUS_KILLED_BIT = 3;
  localparam int unsigned CAP_STATUS_LANE_LSB = 4;  // [5:4]
  localparam int unsigned CAP_LLR_WORDS = 8;

  localparam logic [31:0] VTM_ID_VALUE = 32'h5654_4D31;  // "VTM1"
  localparam logic [31:0] VTM_VERSION_VALUE = 32'h0001_0000;

  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned WEIGHT_W = 4;

  // Interrupt bit positions in REG_IRQ_STATUS and REG_IRQ_ENABLE.
  localparam int unsigned IRQ_JOB_DONE = 0;
  localparam int unsigned IRQ_JOB_ERR = 1;
  localparam int unsigned IRQ_CNT_OVF = 2;
  localparam int unsigned IRQ_TRACE_FULL = 3;
  localparam int unsigned IRQ_NUM = 4;

  // ---------------------------------------------------------------------------------------------
  // Tile buffer slot layout, in complex elements: H row-major at 0, y vector j at
  // TB_Y_OFFSET + j * NR (compact).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned TB_Y_OFFSET = NR_MAX * NT_MAX;
  localparam int unsigned TB_SLOT_ELEMS = TB_Y_OFFSET + Y_PER_TILE * NR_MAX;
  localparam int unsigned TB_ELEM_W = $clog2(TB_SLOT_ELEMS);
  // Slots per tile buffer: a parameter of vtm_tile_buf (SLOTS, 2 .. TB_SLOTS_MAX, chosen per
  // configuration by vtm_top); the slot index fields below are sized for the largest.
  localparam int unsigned TB_SLOTS_MAX = 16;
  localparam int unsigned TB_SLOT_W = $clog2(TB_SLOTS_MAX);

  // ---------------------------------------------------------------------------------------------
  // Rotation replay. A group of G subcarriers that share one H is one TILE_H tile (H and its
  // first min(G, Y_PER_TILE) y vectors) followed by TILE_Y tiles (up to Y_PER_TILE y vectors
  // each) sent to the same QR engine. A group with more than one tile holds one record entry of
  // its engine, allocated by the job manager when it dispatches the TILE_H tile and named by
  // vtm_tile_hdr_t.rec in every tile of the group: the entry is the index of the direction
  // record in that engine's rotation replay and of the group's R in the distributor. The job
  // manager frees the entry when the distributor reports the group's last vector
  // (vtm_rec_free_t), or when the owning job context is freed with the group still open
  // (abort, error), so neither the replay nor the distributor tracks occupancy. Each allocation
  // of an entry flips its generation bit (vtm_tile_hdr_t.rec_gen): the replay keeps the bit with
  // the stored record and applies a record to a TILE_Y vector only when the two agree, so a
  // vector never uses the record of the entry's previous group, even one left open by an abort.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned REC_DEPTH_MAX = 8;  // record entries per QR engine, largest config
  localparam int unsigned REC_W = $clog2(REC_DEPTH_MAX);

  // ---------------------------------------------------------------------------------------------
  // Job manager -> read DMA: fetch command.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [0:0] {
    FETCH_DESC = 1'b0,  // descriptor, data returns to the job manager
    FETCH_TILE = 1'b1   // H or y samples, data returns to a tile buffer slot
  } vtm_fetch_dest_e;

  localparam int unsigned FETCH_LEN_W = 13;  // bytes, 4..4096

  typedef struct packed {
    logic [AXI_AW-1:0]      addr;    // byte address, multiple of 4
    logic [FETCH_LEN_W-1:0] nbytes;  // multiple of 4
    vtm_fetch_dest_e        dest;
    logic [CTX_W-1:0]       ctx;     // owning job context (ring * 2 + slot)
    logic [RING_W-1:0]      ring;
    logic [QR_IDX_W-1:0]    engine;  // tile buffer (FETCH_TILE)
    logic [TB_SLOT_W-1:0]   slot;    // tile slot (FETCH_TILE)
    logic [TB_ELEM_W-1:0]   elem;    // first complex element in the slot (FETCH_TILE)
  } vtm_fetch_cmd_t;

  // Read DMA -> tile buffer: one beat's control; the beat's data (AXI_DW bits, complex element
  // j of the beat in bits 32j+31:32j) travels beside it on its own port.
  localparam int unsigned BEAT_LANES_MAX = AXI_DW_MAX / 32;

  typedef struct packed {
    logic [QR_IDX_W-1:0]       engine;
    logic [TB_SLOT_W-1:0]      slot;
    logic [TB_ELEM_W-1:0]      elem_lane0;  // slot element of beat lane 0, modulo 2^TB_ELEM_W
    logic [BEAT_LANES_MAX-1:0] lane_valid;  // lanes that carry an element of this fetch
    logic                      err;         // RRESP was SLVERR or DECERR
  } vtm_tb_beat_t;

  // Read DMA -> job manager: descriptor beat control (data beside it).
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [2:0]        beat;  // beat index within the 64-byte descriptor (aligned)
    logic              last;
    logic              err;
  } vtm_desc_beat_t;

  // Read DMA -> job manager: read error of a tile fetch, a single-cycle pulse.
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [AXI_AW-1:0] addr;  // address of the failing burst
  } vtm_rd_err_t;

  // ---------------------------------------------------------------------------------------------
  // Tiles and vectors.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [0:0] {
    TILE_H = 1'b0,  // H plus up to Y_PER_TILE y vectors, to the QR engine
    TILE_Y = 1'b1   // y vectors only, sharing the group's earlier H (rotation replay)
  } vtm_tile_kind_e;

  localparam int unsigned LLR_BYTES_W = $clog2(LLR_PER_VEC_MAX + 1);

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [RING_W-1:0]      ring;
    vtm_tile_kind_e         kind;
    vtm_det_params_t        params;
    logic [YT_W-1:0]        nvec;        // y vectors in this tile, 1..Y_PER_TILE
    logic [VCOUNT_W-1:0]    vec_first;   // job vector index of the tile's first vector
    logic [AXI_AW-1:0]      llr_addr;    // LLR byte address of the tile's first vector
    logic [LLR_BYTES_W-1:0] llr_bytes;   // NT * bits per symbol
    logic                   group_last;  // last tile of its H group
    logic [REC_W-1:0]       rec;         // record entry of the group (engine-local); used when
                                         // the group has more than one tile, else zero
    logic                   rec_gen;     // generation bit of that entry's allocation
    logic                   job_last;    // last tile of the job
    logic                   capture;     // the job has capture armed
  } vtm_tile_hdr_t;

  // Job manager -> tile buffer: tile command, queued in slot order.
  typedef struct packed {
    vtm_tile_hdr_t        hdr;
    logic [TB_SLOT_W-1:0] slot;
    logic [TB_ELEM_W:0]   elems;  // complex elements the read DMA will write into the slot
  } vtm_tile_cmd_t;

  // Tile buffer -> QR engine: one complex number per cycle in the input schedule.
  typedef struct packed {
    vtm_tile_hdr_t       hdr;    // valid with first
    vtm_sample_t sample;
    logic                first;  // first element of the tile
    logic                last;   // last element of the tile
    logic                err;    // the tile's read error flag
  } vtm_qr_in_t;

  // QR engine -> distributor: one z vector per transfer, R repeated with each.
  typedef struct packed {
    vtm_tile_hdr_t   hdr;
    logic [YT_W-1:0] vec;   // index in the tile, 0..nvec-1
    logic            last;  // last vector of the tile
    logic            err;   // the tile's read error flag
    vtm_rmat_t       r;     // normalised by the constellation constant
    vtm_zvec_t       z;
  } vtm_qr_vec_t;

  // Tile buffer -> rotation replay: one y vector of a TILE_Y tile per transfer.
  typedef struct packed {
    vtm_tile_hdr_t            hdr;
    logic [YT_W-1:0]          vec;   // index in the tile, 0..nvec-1
    logic                     last;  // last vector of the tile
    logic                     err;   // the tile's read error flag
    vtm_sample_t [NR_MAX-1:0] y;     // y[i] for i < nr, zero above
  } vtm_rep_in_t;

  // Rotation replay -> distributor: one z vector of a TILE_Y tile per transfer. R is the group's,
  // kept by the distributor at entry hdr.rec of the engine since the group's TILE_H tile.
  typedef struct packed {
    vtm_tile_hdr_t   hdr;
    logic [YT_W-1:0] vec;   // index in the tile, 0..nvec-1
    logic            last;  // last vector of the tile
    logic            err;   // the tile's read error flag
    vtm_zvec_t       z;
  } vtm_rep_vec_t;

  // Job manager -> distributor: tile order FIFO entry, one per dispatched tile. The distributor
  // takes the tile's vectors from engine `engine`: its QR engine for TILE_H, its rotation replay
  // for TILE_Y.
  typedef struct packed {
    logic [QR_IDX_W-1:0] engine;
    vtm_tile_kind_e      kind;
  } vtm_dist_order_t;

  // Distributor -> job manager: the last vector of a group with a record entry has left the
  // distributor; entry `rec` of engine `engine` is free. A single-cycle pulse.
  typedef struct packed {
    logic [QR_IDX_W-1:0] engine;
    logic [REC_W-1:0]    rec;
  } vtm_rec_free_t;

  // ---------------------------------------------------------------------------------------------
  // Distributor -> lanes -> output reorder -> write DMA.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SEQ_W = 16;  // global sequence number, wraps
  localparam int unsigned REORDER_LIMIT = 128;
  localparam int unsigned ROB_W = $clog2(REORDER_LIMIT);

  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [RING_W-1:0]      ring;
    logic [SEQ_W-1:0]       seq;        // global sequence number in tile dispatch order
    logic [VCOUNT_W-1:0]    vec_index;  // index of the vector in its job
    logic [AXI_AW-1:0]      llr_addr;   // LLR byte address of this vector
    logic [LLR_BYTES_W-1:0] llr_bytes;
    logic                   job_last;   // last vector of its job
    logic                   killed;     // retire without writing
    logic                   capture;
  } vtm_vec_tag_t;

  typedef struct packed {
    vtm_vec_tag_t    tag;
    vtm_det_params_t params;
    vtm_rmat_t       r;
    vtm_zvec_t       z;
  } vtm_lane_in_t;

  // LLR bytes in memory order: byte b of the vector at llr[b] (layer-major, then bit b0..b(m-1)).
  typedef logic [LLR_PER_VEC_MAX-1:0][LLR_W-1:0] vtm_llr_vec_t;

  localparam int unsigned DP_CNT_W = $clog2(K_LIMIT * LEVELS_MAX + 1);

  typedef struct packed {
    vtm_vec_tag_t        tag;
    vtm_llr_vec_t        llr;
    logic [DP_CNT_W-1:0] dp_used;        // discarded paths that filled a table entry
    logic [DP_CNT_W-1:0] relaxed_fills;  // entries filled by the relaxed rule
  } vtm_lane_out_t;

  // Output reorder -> write DMA: vectors strictly in sequence order.
  typedef struct packed {
    vtm_vec_tag_t tag;
    vtm_llr_vec_t llr;
  } vtm_wr_vec_t;

  // Write DMA -> job manager: vectors whose LLR writes have all been answered (or that were
  // killed), a single-cycle pulse.
  localparam int unsigned RETIRE_CNT_W = 9;

  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic [RETIRE_CNT_W-1:0] nvec;
    logic [AXI_AW-1:0]       addr;  // AWADDR of the failing burst (valid with err)
    logic                    err;   // a BRESP of these vectors was SLVERR or DECERR
  } vtm_retire_t;

  // Job manager -> write DMA: descriptor status write-back (one 32-bit word).
  typedef struct packed {
    logic [AXI_AW-1:0] addr;  // descriptor base + 4 * DW_STATUS
    logic [31:0]       data;
    logic [RING_W-1:0] ring;
  } vtm_status_wr_t;

  // Write DMA -> job manager: status write answered, a single-cycle pulse.
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic              err;
  } vtm_status_ack_t;

  // Kill mask: bit c set while job context c is being aborted or has failed. Units look up a
  // vector's context in it; it never removes an item from a pipeline.
  typedef logic [CTX_LIMIT-1:0] vtm_ctx_mask_t;

endpackage
