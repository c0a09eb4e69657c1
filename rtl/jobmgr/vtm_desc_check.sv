// vtm_desc_check: descriptor buffer and validation of one ring.
// Function: holds one descriptor of the ring. load_i (the ring's descriptor fetch was taken)
//   starts a load; the returning beats of this ring write the descriptor fields directly from
//   their fixed word lanes and are checked word by word as they arrive (field ranges, 4-byte
//   alignment of H/y bases and strides, reserved words zero). In the cycle after the last beat
//   the derived values (element and byte counts, y run flag, 3 * stride) are computed and the
//   result is reported: ST_OK leaves the descriptor in the buffer until take_i or discard_i;
//   ST_BAD_DESC or ST_DESC_ERR (a beat with a read error) empties it.
// Latency: result one cycle after the last beat.
// Handshakes: beats are pulses, always accepted; done_o is a single-cycle pulse with status_o.
// Reset: the buffer state and the flags reset; the descriptor fields have enables, no reset.
module vtm_desc_check
  import vtm_pkg::*;
  import vtm_jm_pkg::*;
#(
    parameter int unsigned RING    = 0,
    parameter int unsigned K_MAX   = 16,
    parameter vtm_mod_e    MOD_MAX = MOD_QAM256,
    parameter int unsigned AXI_DW  = 128
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Descriptor beats of every ring (registered by vtm_desc_fetch)
    input  logic                        beat_valid_i,
    input  vtm_desc_beat_t              beat_i,
    // The status word and the bits above each field are not used.
    // verilator lint_off UNUSEDSIGNAL
    input  logic           [AXI_DW-1:0] beat_data_i,
    // verilator lint_on UNUSEDSIGNAL
    // Buffer control from the ring controller
    input  logic                        load_i,
    input  logic                        take_i,
    input  logic                        discard_i,
    // Buffer state and load result
    output logic                        busy_o,
    output logic                        full_o,
    output logic                        done_o,
    output vtm_status_e                 status_o,
    output vtm_jm_desc_t                desc_o
);

  localparam int unsigned WordsPerBeat = AXI_DW / 32;
  // Constellations up to MOD_MAX are legal (bit m set for legal encoding m).
  localparam logic [3:0] ModLegal = 4'((32'd2 << MOD_MAX) - 32'd1);

  if (AXI_DW != 64 && AXI_DW != 128) begin : gen_dw_check
    $error("vtm_desc_check: AXI_DW must be 64 or 128");
  end

  typedef enum logic [1:0] {
    DC_EMPTY = 2'd0,  // no descriptor
    DC_LOAD  = 2'd1,  // fetch taken, beats arriving
    DC_CHECK = 2'd2,  // last beat seen: derived values and result this cycle
    DC_FULL  = 2'd3   // validated descriptor waiting for a job context
  } vtm_dc_state_e;

  vtm_dc_state_e                        state_q;
  vtm_dc_state_e                        state_d;
  logic                                 beat_hit;
  logic          [DESC_WORDS-1:0]       word_wr;
  logic          [DESC_WORDS-1:0]       word_bad;
  logic          [DESC_WORDS-1:0][31:0] word_data;
  logic                                 bad_q;
  logic                                 bad_d;
  logic                                 err_q;
  logic                                 err_d;
  vtm_jm_desc_t                         desc_q;
  logic          [           5:0]       nt_mbits_half;

  assign beat_hit = beat_valid_i && (state_q == DC_LOAD) && (beat_i.ring == RING_W'(RING));

  // Word w of the descriptor arrives in beat w / WordsPerBeat, lane w % WordsPerBeat.
  for (genvar w = 0; w < DESC_WORDS; w++) begin : gen_word
    assign word_data[w] = beat_data_i[32*(w%WordsPerBeat)+:32];
    assign word_wr[w]   = beat_hit && (beat_i.beat == 3'(w / WordsPerBeat));
  end

  // ---------------------------------------------------------------------------------------------
  // Checks of each word on its own (the descriptor validation rules need no other word).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic [NT_W-1:0] nt;
    logic [NR_W-1:0] nr;
    logic [     1:0] modu;
    logic [     4:0] k;
    logic [ G_W-1:0] g;
    word_bad = '0;
    nt = word_data[DW_SIZES][2:0];
    nr = word_data[DW_SIZES][6:4];
    modu = word_data[DW_SIZES][9:8];
    k = word_data[DW_SIZES][20:16];
    g = word_data[DW_GROUP][12:0];
    word_bad[DW_SIZES] = (nt == '0) || (nt > NT_W'(NT_MAX)) || (nr < nt) ||
        (nr > NR_W'(NR_MAX)) || !ModLegal[modu] || (k == '0) || (k > 5'(K_MAX));
    word_bad[DW_GROUP] = (g == '0) || (g > G_W'(G_MAX));
    word_bad[DW_COUNT] = (word_data[DW_COUNT][VCOUNT_W-1:0] == '0);
    word_bad[DW_LLR] = (word_data[DW_LLR][22:16] == '0);
    word_bad[DW_H_BASE] = (word_data[DW_H_BASE][1:0] != 2'b00);
    word_bad[DW_Y_BASE] = (word_data[DW_Y_BASE][1:0] != 2'b00);
    word_bad[DW_H_STRIDE] = (word_data[DW_H_STRIDE][1:0] != 2'b00);
    word_bad[DW_Y_STRIDE] = (word_data[DW_Y_STRIDE][1:0] != 2'b00);
    word_bad[DW_RSVD_APRIORI] = (word_data[DW_RSVD_APRIORI] != '0);
    word_bad[DW_RSVD_PREPROC] = (word_data[DW_RSVD_PREPROC] != '0);
    word_bad[DW_RSVD_15] = (word_data[DW_RSVD_15] != '0);
  end

  // ---------------------------------------------------------------------------------------------
  // Buffer state and the accumulated error flags.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      DC_EMPTY: begin
        if (load_i) begin
          state_d = DC_LOAD;
        end
      end
      DC_LOAD: begin
        if (beat_hit && beat_i.last) begin
          state_d = DC_CHECK;
        end
      end
      DC_CHECK: begin
        state_d = (err_q || bad_q) ? DC_EMPTY : DC_FULL;
      end
      DC_FULL: begin
        if (take_i || discard_i) begin
          state_d = DC_EMPTY;
        end
      end
      default: begin
        state_d = DC_EMPTY;
      end
    endcase
  end

  always_comb begin
    bad_d = bad_q;
    err_d = err_q;
    if (load_i) begin
      bad_d = 1'b0;
      err_d = 1'b0;
    end else if (beat_hit) begin
      bad_d = bad_q | ((word_wr & word_bad) != '0);
      err_d = err_q | beat_i.err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DC_EMPTY;
      bad_q   <= 1'b0;
      err_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      bad_q   <= bad_d;
      err_q   <= err_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Descriptor fields, written from their word lanes (datapath: enables, no reset).
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (word_wr[DW_SIZES]) begin
      desc_q.params.nt   <= word_data[DW_SIZES][2:0];
      desc_q.params.nr   <= word_data[DW_SIZES][6:4];
      desc_q.params.modu <= vtm_mod_e'(word_data[DW_SIZES][9:8]);
      desc_q.params.k    <= word_data[DW_SIZES][16+:K_W];
      // The job manager fills in its sample of the global LLR sign register at job start.
      desc_q.params.llr_inv <= 1'b0;
    end
    if (word_wr[DW_FLAGS]) begin
      desc_q.flags <= word_data[DW_FLAGS][3:0];
    end
    if (word_wr[DW_GROUP]) begin
      desc_q.g <= word_data[DW_GROUP][G_W-1:0];
    end
    if (word_wr[DW_COUNT]) begin
      desc_q.count <= word_data[DW_COUNT][VCOUNT_W-1:0];
    end
    if (word_wr[DW_LLR]) begin
      desc_q.params.scale <= word_data[DW_LLR][LLR_SCALE_W-1:0];
      desc_q.params.clip  <= word_data[DW_LLR][16+:LLR_CLIP_W];
    end
    if (word_wr[DW_H_BASE]) begin
      desc_q.h_base[31:0] <= word_data[DW_H_BASE];
    end
    if (word_wr[DW_Y_BASE]) begin
      desc_q.y_base[31:0] <= word_data[DW_Y_BASE];
    end
    if (word_wr[DW_LLR_BASE]) begin
      desc_q.llr_base[31:0] <= word_data[DW_LLR_BASE];
    end
    if (word_wr[DW_BASE_HI]) begin
      desc_q.h_base[AXI_AW-1:32]   <= word_data[DW_BASE_HI][7:0];
      desc_q.y_base[AXI_AW-1:32]   <= word_data[DW_BASE_HI][15:8];
      desc_q.llr_base[AXI_AW-1:32] <= word_data[DW_BASE_HI][23:16];
    end
    if (word_wr[DW_H_STRIDE]) begin
      desc_q.h_stride <= word_data[DW_H_STRIDE];
    end
    if (word_wr[DW_Y_STRIDE]) begin
      desc_q.y_stride <= word_data[DW_Y_STRIDE];
    end
    if (word_wr[DW_JOB_TAG]) begin
      desc_q.tag <= word_data[DW_JOB_TAG][TAG_STATUS_W-1:0];
    end
  end

  // Derived values, once per job, in the check cycle (shift-add only).
  assign nt_mbits_half = vtm_mul3x3(desc_q.params.nt, {1'b0, desc_q.params.modu} + 3'd1);

  always_ff @(posedge clk_i) begin
    if (state_q == DC_CHECK) begin
      desc_q.y_run        <= (desc_q.y_stride == {27'd0, desc_q.params.nr, 2'b00});
      desc_q.h_elems      <= vtm_mul3x3(desc_q.params.nr, desc_q.params.nt);
      desc_q.y_stride_x3  <= {2'b00, desc_q.y_stride} + {1'b0, desc_q.y_stride, 1'b0};
      desc_q.llr_bytes    <= LLR_BYTES_W'({nt_mbits_half, 1'b0});
      desc_q.llr_bytes_x3 <= {nt_mbits_half, 2'b00} + {1'b0, nt_mbits_half, 1'b0};
    end
  end

  assign desc_o   = desc_q;

  assign busy_o   = (state_q == DC_LOAD) || (state_q == DC_CHECK);
  assign full_o   = (state_q == DC_FULL);
  assign done_o   = (state_q == DC_CHECK);
  assign status_o = err_q ? ST_DESC_ERR : (bad_q ? ST_BAD_DESC : ST_OK);

endmodule
