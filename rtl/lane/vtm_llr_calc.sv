// vtm_llr_calc: LLR computation and output register of the last-level/LLR unit (the thesis,
//   section 4.4.8; specification, step 4 of section "Last-level and LLR unit").
// Function: per bit q with both values filled: D = PED_1 - PED_0, mag = min((S |D| + 2^17) >> 18,
//   C), LLR = sign(D) mag; only PED_0 filled: +C; only PED_1 filled: -C; then negated when
//   llr_inv. S = scale (Q8.8), C = clip. Sixteen bits (two layers) per cycle in three stages
//   (difference, 16 x 20 multiplies, rounding and clip), ceil(NT/2) cycles per vector. The
//   counters are the counts of the relaxed fill's masks (entries filled, DPs that filled one). The
//   bytes are placed in memory order (byte layer * m + j, 0 at and above NT * m), the tag is
//   taken from the tag queue with killed ORed with its context's kill mask bit, and the survivor
//   list rides along from its queue.
// Latency: ceil(NT/2) + 4 cycles from the table to the output register.
// Throughput: one vector every ceil(NT/2) cycles (one more when the output stalls).
// Handshakes: res_load_i (a flop of the relaxed fill) loads res_i, only when res_ready_next_o
//   said in the cycle before that the input register has room; tag_valid_i / tag_pop_o (pop
//   only while valid); out valid/ready with out_o from a register and the survivor list from
//   its queue's head (surv_pop_o with the output transfer).
module vtm_llr_calc
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
  import vtm_llr_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // Final table and counters of a vector: loaded in this cycle; room in the next cycle
    input  logic          res_load_i,
    output logic          res_ready_next_o,
    input  vtm_llr_res_t  res_i,
    // Tag queue (vectors in lane order)
    input  logic          tag_valid_i,
    output logic          tag_pop_o,
    input  vtm_vec_tag_t  tag_i,
    input  vtm_ctx_mask_t kill_mask_i,
    // Survivor queue head, popped with the output
    output logic          surv_pop_o,
    // Output
    output logic          out_valid_o,
    input  logic          out_ready_i,
    output vtm_lane_out_t out_o
);

  localparam int unsigned CH_LAYERS = 2;  // layers per cycle
  localparam int unsigned CH_SHIFT = $clog2(CH_LAYERS);
  localparam int unsigned LANES = CH_LAYERS * MBITS_MAX;  // bits per cycle
  localparam int unsigned CHUNKS = NT_MAX / CH_LAYERS;
  localparam int unsigned PROD_BITS = LLR_SCALE_W + PED_W;  // S * |D|
  localparam int unsigned LLR_SHIFT = 18;  // Q8.8 * Q10.10 to an integer
  localparam int unsigned MAGR_W = PROD_BITS - LLR_SHIFT + 1;
  localparam int unsigned CH_W = $clog2(CHUNKS);
  localparam logic [NT_W-1:0] NT_ONE = 1;
  localparam logic [CH_W-1:0] CH_ONE = 1;

  if ((NT_MAX % CH_LAYERS != 0) || (CHUNKS < 2)) begin : gen_chunk_check
    $error("vtm_llr_calc: NT_MAX must be a multiple of CH_LAYERS, with at least two chunks");
  end

  typedef logic signed [LLR_W-1:0] llr_t;

  // Per lane through the stages.
  typedef struct packed {
    logic             f0;     // PED_0 filled
    logic             f1;     // PED_1 filled
    logic             pos;    // D > 0
    logic             zero;   // D = 0
    logic [PED_W-1:0] mag_d;  // |D|
  } d_t;

  typedef struct packed {
    logic                 f0;
    logic                 f1;
    logic                 pos;
    logic                 zero;
    logic [PROD_BITS-1:0] prod;
  } p_t;

  // Per chunk: its place and the vector's parameters and counters.
  typedef struct packed {
    vtm_llr_info_t       info;
    logic [DP_CNT_W-1:0] dp_used;
    logic [DP_CNT_W-1:0] relaxed_fills;
  } meta_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic            last;  // the vector's last chunk (the one with layer NT-1)
    meta_t           res;
  } c_t;

  // ---------------------------------------------------------------------------------------------
  // Input register and chunk issue.
  // ---------------------------------------------------------------------------------------------
  logic adv;  // the chunk pipeline moves
  logic asm_full_q;  // the assembly register holds a complete vector
  logic in_valid_q;
  vtm_llr_res_t in_q;
  logic [CH_W-1:0] ch_q;
  logic ch_last_q;  // chunk ch_q is the vector's last (layers at and above NT skipped)
  logic in_load;
  logic issue;
  logic issue_last;
  logic [CH_W-1:0] ch_next;
  logic in_valid_d;
  logic ch_last_d;
  logic asm_full_d;

  // Chunk ch holds the vector's last layer NT-1.
  function automatic logic ch_is_last(logic [NT_W-1:0] nt, logic [CH_W-1:0] ch);
    return CH_W'((nt - NT_ONE) >> CH_SHIFT) == ch;
  endfunction

  // The last-chunk decision is a flop, set when the vector is loaded and when a chunk issues.
  // The input register has room when it is empty, or when its last chunk issues with the
  // assembly register free (then adv is 1 whatever the output side does); the relaxed fill
  // reads that room one cycle ahead (res_ready_next_o, from the D inputs of these flops) and
  // loads the register with a flop of its own, so neither the chunk count nor the output's
  // ready reaches the enables of this register or of the fill's DP table in the same cycle.
  // A vector whose last chunk waits for a full assembly register is loaded one cycle after
  // that chunk issues.
  assign issue      = in_valid_q & adv;
  assign issue_last = issue & ch_last_q;
  assign in_load    = res_load_i;
  assign ch_next    = ch_q + CH_ONE;
  assign in_valid_d = in_load | (in_valid_q & ~issue_last);

  always_comb begin
    if (in_load) begin
      ch_last_d = ch_is_last(res_i.info.params.nt, '0);
    end else if (issue) begin
      ch_last_d = ch_is_last(in_q.info.params.nt, ch_next);
    end else begin
      ch_last_d = ch_last_q;
    end
  end

  assign res_ready_next_o = ~in_valid_d | (ch_last_d & ~asm_full_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      ch_q       <= '0;
      ch_last_q  <= 1'b0;
    end else begin
      in_valid_q <= in_valid_d;
      ch_last_q  <= ch_last_d;
      if (in_load) begin
        ch_q <= '0;
      end else if (issue) begin
        ch_q <= ch_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_load) begin
      in_q <= res_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters of the relaxed fill: the entries it filled and the DPs that filled at least one.
  // ---------------------------------------------------------------------------------------------
  logic [DP_CNT_W-1:0] relaxed_fills;
  logic [DP_CNT_W-1:0] dp_used;

  always_comb begin
    relaxed_fills = '0;
    dp_used       = '0;
    for (int unsigned q = 0; q < QBITS; q++) begin
      relaxed_fills = relaxed_fills + DP_CNT_W'(in_q.relax[q]);
    end
    for (int unsigned d = 0; d < DP_LIST_MAX; d++) begin
      dp_used = dp_used + DP_CNT_W'(in_q.dp_hit[d]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 1: differences of chunk ch_q.
  // ---------------------------------------------------------------------------------------------
  logic             s1_valid_q;
  c_t               s1_c_q;
  d_t   [LANES-1:0] s1_d;
  d_t   [LANES-1:0] s1_q;

  // One subtraction per lane, x = PED_other - PED_first (the table keeps the first path's value
  // and PED once and per bit the other value's entry, vtm_llr_pkg): D = PED_1 - PED_0 is x when
  // the first path's bit is 0 and -x when it is 1, so |D| is |x| (x's two's complement when its
  // borrow is set) and D > 0 when x is nonzero and its borrow equals the first path's bit. The
  // first path's value is filled in every bit.
  always_comb begin
    logic        [PED_W:0] x;
    logic                  ml;
    logic                  oth;
    logic                  zero;
    int unsigned           q;
    for (int unsigned j = 0; j < LANES; j++) begin
      q             = 32'(ch_q) * LANES + j;
      ml            = in_q.tab.ml_bit[q];
      oth           = in_q.tab.filled[q];
      x             = {1'b0, in_q.tab.ped[q]} - {1'b0, in_q.tab.ml_ped};
      zero          = (x == '0);
      s1_d[j].f0    = ml ? oth : 1'b1;
      s1_d[j].f1    = ml ? 1'b1 : oth;
      s1_d[j].pos   = ~zero & ~(x[PED_W] ^ ml);
      s1_d[j].zero  = zero;
      s1_d[j].mag_d = x[PED_W] ? (~x[PED_W-1:0] + PED_W'(1'b1)) : x[PED_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (adv) begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_q        <= s1_d;
      s1_c_q.ch   <= ch_q;
      s1_c_q.last <= ch_last_q;
      s1_c_q.res  <= '{info: in_q.info, dp_used: dp_used, relaxed_fills: relaxed_fills};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: S * |D| (16 x 20 bits).
  // ---------------------------------------------------------------------------------------------
  logic             s2_valid_q;
  c_t               s2_c_q;
  p_t   [LANES-1:0] s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (adv) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && s1_valid_q) begin
      s2_c_q <= s1_c_q;
      for (int unsigned j = 0; j < LANES; j++) begin
        s2_q[j].f0   <= s1_q[j].f0;
        s2_q[j].f1   <= s1_q[j].f1;
        s2_q[j].pos  <= s1_q[j].pos;
        s2_q[j].zero <= s1_q[j].zero;
        s2_q[j].prod <= PROD_BITS'(s1_c_q.res.info.params.scale) * PROD_BITS'(s1_q[j].mag_d);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: rounding, clip, sign; the bytes of the chunk go into the assembly register.
  // ---------------------------------------------------------------------------------------------
  llr_t [LANES-1:0] s3_llr;

  // Magnitude and sign apart, so that one negation follows the rounding and the clip.
  always_comb begin
    logic [    MAGR_W-1:0] mag;
    logic [LLR_CLIP_W-1:0] clip;
    logic [LLR_CLIP_W-1:0] m;
    logic                  neg;
    clip = s2_c_q.res.info.params.clip;
    for (int unsigned j = 0; j < LANES; j++) begin
      // (S |D| + 2^17) >> 18: the upper bits plus the rounding bit.
      mag = MAGR_W'(s2_q[j].prod[PROD_BITS-1:LLR_SHIFT]) + MAGR_W'(s2_q[j].prod[LLR_SHIFT-1]);
      if (s2_q[j].f0 && s2_q[j].f1) begin
        m   = (mag > MAGR_W'(clip)) ? clip : mag[LLR_CLIP_W-1:0];
        m   = s2_q[j].zero ? '0 : m;
        neg = ~s2_q[j].pos;
      end else begin
        // One hypothesis only: the clip with its sign; none at all cannot occur (the bound
        // checker asserts it) and gives 0.
        m   = (s2_q[j].f0 | s2_q[j].f1) ? clip : '0;
        neg = s2_q[j].f1;
      end
      neg       = neg ^ s2_c_q.res.info.params.llr_inv;
      s3_llr[j] = neg ? -llr_t'({1'b0, m}) : llr_t'({1'b0, m});
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assembly register (bit order q) and the output register (memory order).
  // ---------------------------------------------------------------------------------------------
  llr_t          [QBITS-1:0] asm_q;
  meta_t                     asm_res_q;
  logic                      asm_move;
  logic                      out_valid_q;
  vtm_lane_out_t             out_q;
  vtm_llr_vec_t              llr_mem;

  assign asm_move   = asm_full_q & tag_valid_i & (~out_valid_q | out_ready_i);
  assign adv        = ~asm_full_q | asm_move;
  assign asm_full_d = adv ? (s2_valid_q & s2_c_q.last) : asm_full_q;
  assign tag_pop_o  = asm_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_full_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      asm_full_q <= asm_full_d;
      if (~out_valid_q | out_ready_i) begin
        out_valid_q <= asm_move;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && s2_valid_q) begin
      for (int unsigned j = 0; j < LANES; j++) begin
        asm_q[32'(s2_c_q.ch)*LANES+j] <= s3_llr[j];
      end
      asm_res_q <= s2_c_q.res;
    end
  end

  // Byte b = i * m + j holds bit j of layer i for i < NT, j < m.
  always_comb begin
    int unsigned m;
    int unsigned i;
    int unsigned j;
    m = 2 * (32'(asm_res_q.info.params.modu) + 1);
    for (int unsigned b = 0; b < LLR_PER_VEC_MAX; b++) begin
      llr_mem[b] = '0;
      for (int unsigned mm = 2; mm <= MBITS_MAX; mm += 2) begin
        i = b / mm;
        j = b % mm;
        if ((m == mm) && (i < 32'(asm_res_q.info.params.nt))) begin
          llr_mem[b] = unsigned'(asm_q[i*MBITS_MAX+j]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (asm_move) begin
      out_q.tag           <= tag_i;
      out_q.tag.killed    <= tag_i.killed | kill_mask_i[tag_i.ctx];
      out_q.llr           <= llr_mem;
      out_q.dp_used       <= asm_res_q.dp_used;
      out_q.relaxed_fills <= asm_res_q.relaxed_fills;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;
  assign surv_pop_o  = out_valid_q & out_ready_i;

endmodule
