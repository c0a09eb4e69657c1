// vtm_rep_obuf: output buffer of the rotation replay.
// Function: DEPTH slots in issue order. A vector takes a slot when it is issued into the
//   pipeline (alloc_i, only while alloc_ok_o): its header, vector index, last and error flags
//   are written into the slot's row of the metadata RAM; its z is written into the same row of
//   the z RAM when the pipeline completes it (done_i; vectors complete in issue order). The
//   oldest completed slot is read into the RAMs' read registers, which are the output register
//   (rep_dist_data_o holds while valid and not ready); the slot is freed when the vector is
//   taken. alloc_ok_o is the credit: the pipeline never stalls, so a vector enters it only with
//   a slot for its result, and back-pressure reaches the input through it.
// Latency: rep_dist_valid_o two cycles after done_i (one to count it, one to read it).
// Throughput: one vector per cycle out while rep_dist_ready_i is high.
// Handshakes: rep_dist_* valid/ready; alloc_ok_o comes from flops only.
module vtm_rep_obuf
  import vtm_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned PtrW  = $clog2(DEPTH),
    localparam int unsigned CntW  = $clog2(DEPTH + 1)
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // Slot allocation at issue
    output logic           alloc_ok_o,
    input  logic           alloc_i,
    input  vtm_rep_vmeta_t alloc_meta_i,
    // Completion
    input  logic           done_i,
    input  vtm_zvec_t      done_z_i,
    // Replay -> distributor
    output logic           rep_dist_valid_o,
    input  logic           rep_dist_ready_i,
    output vtm_rep_vec_t   rep_dist_data_o
);

  localparam logic [PtrW-1:0] PtrLast = PtrW'(DEPTH - 1);
  localparam logic [PtrW-1:0] PtrOne = PtrW'(1);
  localparam logic [CntW-1:0] CntOne = CntW'(1);
  localparam logic [CntW-1:0] CntFull = CntW'(DEPTH);

  if (DEPTH < 2) begin : gen_depth_check
    $error("vtm_rep_obuf: DEPTH must be at least 2");
  end

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] done_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CntW-1:0] used_q;  // slots allocated and not yet taken
  logic [CntW-1:0] ready_q;  // slots completed and not yet read
  logic            out_valid_q;
  logic            pop;
  logic            rd;

  function automatic logic [PtrW-1:0] ptr_inc(input logic [PtrW-1:0] p);
    return (p == PtrLast) ? '0 : p + PtrOne;
  endfunction

  assign pop = out_valid_q && rep_dist_ready_i;
  // Read the next completed slot when the output register is empty or being emptied.
  assign rd  = (ready_q != '0) && (!out_valid_q || rep_dist_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      done_ptr_q  <= '0;
      rd_ptr_q    <= '0;
      used_q      <= '0;
      ready_q     <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (alloc_i) begin
        wr_ptr_q <= ptr_inc(wr_ptr_q);
      end
      if (done_i) begin
        done_ptr_q <= ptr_inc(done_ptr_q);
      end
      if (rd) begin
        rd_ptr_q <= ptr_inc(rd_ptr_q);
      end
      used_q      <= used_q + (alloc_i ? CntOne : '0) - (pop ? CntOne : '0);
      ready_q     <= ready_q + (done_i ? CntOne : '0) - (rd ? CntOne : '0);
      out_valid_q <= rd | (out_valid_q & ~rep_dist_ready_i);
    end
  end

  // RAM word of the z RAM.
  typedef struct packed {vtm_zvec_t z;} zword_t;

  vtm_rep_vmeta_t meta_rd;
  zword_t         z_wr;
  zword_t         z_rd;

  assign z_wr.z = done_z_i;

  vtm_ram_1r1w #(
      .WIDTH(unsigned'($bits(vtm_rep_vmeta_t))),
      .DEPTH(DEPTH)
  ) u_meta (
      .clk_i  (clk_i),
      .we_i   (alloc_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(alloc_meta_i),
      .re_i   (rd),
      .raddr_i(rd_ptr_q),
      .rdata_o(meta_rd)
  );

  vtm_ram_1r1w #(
      .WIDTH(unsigned'($bits(zword_t))),
      .DEPTH(DEPTH)
  ) u_z (
      .clk_i  (clk_i),
      .we_i   (done_i),
      .waddr_i(done_ptr_q),
      .wdata_i(z_wr),
      .re_i   (rd),
      .raddr_i(rd_ptr_q),
      .rdata_o(z_rd)
  );

  assign alloc_ok_o           = (used_q != CntFull);
  assign rep_dist_valid_o     = out_valid_q;
  assign rep_dist_data_o.hdr  = meta_rd.hdr;
  assign rep_dist_data_o.vec  = meta_rd.vec;
  assign rep_dist_data_o.last = meta_rd.last;
  assign rep_dist_data_o.err  = meta_rd.err;
  assign rep_dist_data_o.z    = z_rd.z;

endmodule
