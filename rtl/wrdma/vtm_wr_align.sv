// vtm_wr_align: write DMA input stage.
// Function: takes vectors from the output reorder (in sequence order) and status writes from the
//   job manager (status first when both wait). A vector that is killed (tag.killed or its
//   context's bit in the kill mask) is not written: it goes out as a one-vector retire request.
//   Every other item is placed in its bus lanes: byte b of the item moves to byte
//   (addr mod AXI_DW/8) + b of a span of whole beats (a byte rotator by the address low bits),
//   with a byte mask of the bytes it writes. The item is marked contiguous when it starts at the
//   byte after the previous written vector and has the same context.
// Latency: one cycle (input skid buffers); the rotation is combinational into the packer's item
//   register.
// Handshakes: rob_wr and jm_wr_status valid/ready through skid buffers (ready from flops);
//   align_pack valid/ready; align_tab_kill valid/ready (a retire slot granted by the burst table).
module vtm_wr_align
  import vtm_pkg::*;
  import vtm_wr_pkg::*;
#(
    parameter int unsigned AXI_DW = 128,
    localparam int unsigned SpanBytes = ((AXI_DW / 8 - 1 + LLR_PER_VEC_MAX + AXI_DW / 8 - 1) /
        (AXI_DW / 8)) * (AXI_DW / 8)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Vectors from the output reorder, in sequence order
    input  logic                             rob_wr_valid_i,
    output logic                             rob_wr_ready_o,
    input  vtm_wr_vec_t                      rob_wr_vec_i,
    // Status write-back requests from the job manager
    input  logic                             jm_wr_status_valid_i,
    output logic                             jm_wr_status_ready_o,
    input  vtm_status_wr_t                   jm_wr_status_i,
    // Kill mask from the job manager
    input  vtm_ctx_mask_t                    kill_mask_i,
    // Killed vector: one-vector retire request to the burst table
    output logic                             align_tab_kill_valid_o,
    input  logic                             tab_align_kill_ready_i,
    output logic           [      CTX_W-1:0] align_tab_kill_ctx_o,
    // Aligned items to the packer
    output logic                             align_pack_valid_o,
    input  logic                             align_pack_ready_i,
    output vtm_wr_item_t                     align_pack_item_o,
    output logic           [8*SpanBytes-1:0] align_pack_data_o,
    output logic           [  SpanBytes-1:0] align_pack_mask_o
);

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned OffW = unsigned'($clog2(BeatBytes));
  localparam int unsigned SpanBeats = SpanBytes / BeatBytes;
  localparam int unsigned EndW = OffW + LLR_BYTES_W;
  localparam logic [EndW-1:0] EndRound = EndW'(BeatBytes - 1);
  localparam logic [LLR_BYTES_W-1:0] StatusBytes = LLR_BYTES_W'(4);

  if ((AXI_DW != 64) && (AXI_DW != 128)) begin : gen_dw_check
    $error("vtm_wr_align: AXI_DW must be 64 or 128");
  end
  if (SpanBeats > WR_SPAN_BEATS_MAX) begin : gen_span_check
    $error("vtm_wr_align: item span exceeds WR_SPAN_BEATS_MAX");
  end

  // Inputs.
  logic                             vec_valid;
  logic                             vec_ready;
  // The tag's seq, vec_index and capture fields are not needed for writing.
  // verilator lint_off UNUSEDSIGNAL
  vtm_wr_vec_t                      vec;
  // verilator lint_on UNUSEDSIGNAL
  logic                             st_valid;
  logic                             st_ready;
  vtm_status_wr_t                   st;
  logic                             vec_killed;
  // Selected item before alignment.
  logic                             sel_status;
  logic           [     AXI_AW-1:0] sel_addr;
  logic           [LLR_BYTES_W-1:0] sel_nbytes;
  vtm_llr_vec_t                     sel_bytes;
  logic           [       OffW-1:0] sel_off;
  logic           [       EndW-1:0] sel_end;
  logic                             pack_load;
  // Previous written vector: where the next contiguous one starts.
  logic                             exp_valid_q;
  logic           [     AXI_AW-1:0] exp_addr_q;
  logic           [      CTX_W-1:0] exp_ctx_q;
  logic           [  SpanBytes-1:0] mask_base;

  vtm_skid #(
      .WIDTH($bits(vtm_wr_vec_t))
  ) u_vec_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rob_wr_valid_i),
      .in_ready_o (rob_wr_ready_o),
      .in_data_i  (rob_wr_vec_i),
      .out_valid_o(vec_valid),
      .out_ready_i(vec_ready),
      .out_data_o (vec)
  );

  vtm_skid #(
      .WIDTH($bits(vtm_status_wr_t))
  ) u_status_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (jm_wr_status_valid_i),
      .in_ready_o (jm_wr_status_ready_o),
      .in_data_i  (jm_wr_status_i),
      .out_valid_o(st_valid),
      .out_ready_i(st_ready),
      .out_data_o (st)
  );

  // Selection: a waiting status write goes first (one per job, so vectors are not starved).
  always_comb begin
    vec_killed             = vec.tag.killed | kill_mask_i[vec.tag.ctx];
    sel_status             = st_valid;
    align_pack_valid_o     = st_valid | (vec_valid & ~vec_killed);
    align_tab_kill_valid_o = ~st_valid & vec_valid & vec_killed;
    align_tab_kill_ctx_o   = vec.tag.ctx;
    st_ready               = align_pack_ready_i;
    vec_ready              = ~st_valid & (vec_killed ? tab_align_kill_ready_i : align_pack_ready_i);
    pack_load              = align_pack_valid_o & align_pack_ready_i;
  end

  always_comb begin
    sel_bytes = vec.llr;
    if (sel_status) begin
      sel_addr   = st.addr;
      sel_nbytes = StatusBytes;
      sel_bytes  = '0;
      for (int unsigned b = 0; b < 4; b++) begin
        sel_bytes[b] = st.data[8*b+:8];  // little endian: data[7:0] is the first byte
      end
    end else begin
      sel_addr   = vec.tag.llr_addr;
      sel_nbytes = vec.tag.llr_bytes;
    end
    sel_off = sel_addr[OffW-1:0];
    sel_end = EndW'(sel_off) + EndW'(sel_nbytes);
  end

  // Byte rotator and byte mask: byte b goes to byte sel_off + b of the span.
  always_comb begin
    mask_base         = ~({SpanBytes{1'b1}} << sel_nbytes);
    align_pack_mask_o = mask_base << sel_off;
    align_pack_data_o = (8 * SpanBytes)'(sel_bytes) << {sel_off, 3'b000};
  end

  always_comb begin
    align_pack_item_o.addr = sel_addr;
    align_pack_item_o.ctx = sel_status ? '0 : vec.tag.ctx;
    align_pack_item_o.ring = sel_status ? st.ring : vec.tag.ring;
    align_pack_item_o.status = sel_status;
    align_pack_item_o.cont        = ~sel_status & exp_valid_q & (sel_addr == exp_addr_q) &
        (vec.tag.ctx == exp_ctx_q);
    align_pack_item_o.close_after = sel_status | vec.tag.job_last;
    align_pack_item_o.end_aligned = (sel_end[OffW-1:0] == '0);
    align_pack_item_o.nbeats = WR_SPAN_CNT_W'((sel_end + EndRound) >> OffW);
  end

  // Where the next contiguous vector starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_valid_q <= 1'b0;
    end else if (pack_load) begin
      exp_valid_q <= ~sel_status;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_load) begin
      exp_addr_q <= sel_addr + AXI_AW'(sel_nbytes);
      exp_ctx_q  <= vec.tag.ctx;
    end
  end

endmodule
