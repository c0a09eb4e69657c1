// vtm_qr_engine_chk: assertions for vtm_qr_engine, bound into every instance (bind at the end).
// Function: the three valid/ready interfaces follow the handshake rules (vtm_hs_chk); input
//   tiles are framed (first after last), are TILE_H tiles of legal sizes and have
//   NR*NT + nvec*NR elements; output vectors of a tile come in order 0 .. nvec-1 with last on
//   the final one, in the order the tiles entered, with their header and error flag; R is upper
//   triangular inside NT x NT with a real non-negative diagonal and z is zero at and above NT;
//   a direction record leaves only for a tile with group_last = 0, in tile order, with the
//   tile's sizes and header; no first element of a tile that needs a record is taken while a
//   record waits.
module vtm_qr_engine_chk
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          tb_qr_valid_i,
    input logic          tb_qr_ready_o,
    input vtm_qr_in_t    tb_qr_data_i,
    input logic          qr_dist_valid_o,
    input logic          qr_dist_ready_i,
    input vtm_qr_vec_t   qr_dist_data_o,
    input logic          qr_rep_valid_o,
    input logic          qr_rep_ready_i,
    input vtm_dirrec_t   qr_rep_rec_o,
    input vtm_tile_hdr_t qr_rep_hdr_o
);

  vtm_hs_chk #(
      .WIDTH($bits(vtm_qr_in_t))
  ) u_in_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tb_qr_valid_i),
      .ready_i(tb_qr_ready_o),
      .data_i (tb_qr_data_i)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_qr_vec_t))
  ) u_dist_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(qr_dist_valid_o),
      .ready_i(qr_dist_ready_i),
      .data_i (qr_dist_data_o)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_dirrec_t) + $bits(vtm_tile_hdr_t))
  ) u_rep_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(qr_rep_valid_o),
      .ready_i(qr_rep_ready_i),
      .data_i ({qr_rep_rec_o, qr_rep_hdr_o})
  );

  logic          in_take;
  logic          out_take;
  logic          rep_take;
  logic          in_tile_q;
  int unsigned   in_count_q;
  int unsigned   in_expect_q;
  int unsigned   out_vec_q;
  vtm_tile_hdr_t tiles_q      [$];
  logic          errs_q       [$];
  vtm_tile_hdr_t recs_q       [$];
  vtm_tile_hdr_t head;
  logic          head_err;
  logic          tiles_any;
  int unsigned   expect_elems;

  assign in_take = tb_qr_valid_i & tb_qr_ready_o;
  assign out_take = qr_dist_valid_o & qr_dist_ready_i;
  assign rep_take = qr_rep_valid_o & qr_rep_ready_i;
  assign expect_elems = int'(tb_qr_data_i.hdr.params.nr)
      * (int'(tb_qr_data_i.hdr.params.nt) + int'(tb_qr_data_i.hdr.nvec));

  always_comb begin
    tiles_any = (tiles_q.size() != 0);
    head      = tiles_any ? tiles_q[0] : '0;
    head_err  = tiles_any ? errs_q[0] : 1'b0;
  end

  // Shadow of the tiles inside the engine, in entry order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tile_q   <= 1'b0;
      in_count_q  <= 0;
      in_expect_q <= 0;
      out_vec_q   <= 0;
      tiles_q.delete();
      errs_q.delete();
      recs_q.delete();
    end else begin
      if (in_take) begin
        in_tile_q <= ~tb_qr_data_i.last;
        if (!in_tile_q) begin
          in_count_q  <= 1;
          in_expect_q <= expect_elems;
          tiles_q.push_back(tb_qr_data_i.hdr);
          errs_q.push_back(tb_qr_data_i.err);
          if (!tb_qr_data_i.hdr.group_last) begin
            recs_q.push_back(tb_qr_data_i.hdr);
          end
        end else begin
          in_count_q <= in_count_q + 1;
        end
      end
      if (out_take) begin
        if (qr_dist_data_o.last) begin
          out_vec_q <= 0;
          if (tiles_any) begin
            void'(tiles_q.pop_front());
            void'(errs_q.pop_front());
          end
        end else begin
          out_vec_q <= out_vec_q + 1;
        end
      end
      if (rep_take && (recs_q.size() != 0)) begin
        void'(recs_q.pop_front());
      end
    end
  end

  a_in_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_qr_valid_i |-> tb_qr_data_i.first == !in_tile_q)
  else $error("%m: input framing broken (first flag)");

  a_in_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_qr_valid_i && tb_qr_data_i.first |-> tb_qr_data_i.hdr.kind == TILE_H
      && tb_qr_data_i.hdr.params.nt >= 1 && tb_qr_data_i.hdr.params.nt <= NT_MAX
      && tb_qr_data_i.hdr.params.nr >= tb_qr_data_i.hdr.params.nt
      && tb_qr_data_i.hdr.params.nr <= NR_MAX
      && tb_qr_data_i.hdr.nvec >= 1 && tb_qr_data_i.hdr.nvec <= Y_PER_TILE)
  else $error("%m: first element of an illegal tile");

  a_in_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_take && in_tile_q |-> tb_qr_data_i.last == (in_count_q + 1 == in_expect_q))
  else $error("%m: tile element count does not match NR*NT + nvec*NR");

  a_in_last_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_take && !in_tile_q |-> !tb_qr_data_i.last)
  else $error("%m: a tile of one element");

  a_rec_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_take && !in_tile_q && !tb_qr_data_i.hdr.group_last |-> !(qr_rep_valid_o
      && !qr_rep_ready_i))
  else $error("%m: a tile that needs a record was taken while a record waits");

  a_out_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qr_dist_valid_o |-> tiles_any && qr_dist_data_o.hdr == head && qr_dist_data_o.err == head_err
      && int'(qr_dist_data_o.vec) == out_vec_q
      && qr_dist_data_o.last == (int'(qr_dist_data_o.vec) + 1 == int'(head.nvec)))
  else $error("%m: output vector out of tile order or sequence");

  // R and z structure.
  logic shape_ok;
  always_comb begin
    shape_ok = 1'b1;
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      for (int unsigned k = 0; k < NT_MAX; k++) begin
        if ((k < i) || (k >= int'(qr_dist_data_o.hdr.params.nt))
            || (i >= int'(qr_dist_data_o.hdr.params.nt))) begin
          shape_ok &= (qr_dist_data_o.r[i][k] == '0);
        end else if (k == i) begin
          shape_ok &= (qr_dist_data_o.r[i][k].im == '0) && !qr_dist_data_o.r[i][k].re[RZ_W-1];
        end
      end
      if (i >= int'(qr_dist_data_o.hdr.params.nt)) begin
        shape_ok &= (qr_dist_data_o.z[i] == '0);
      end
    end
  end

  a_out_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qr_dist_valid_o |-> shape_ok)
  else $error("%m: R not upper triangular with a real non-negative diagonal, or z not zero");

  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qr_dist_valid_o |-> !$isunknown(
      qr_dist_data_o
  ))
  else $error("%m: X in an output vector");

  a_rep_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qr_rep_valid_o |-> (recs_q.size() != 0) && qr_rep_rec_o.nr == recs_q[0].params.nr
      && qr_rep_rec_o.nt == recs_q[0].params.nt && !$isunknown(
      qr_rep_rec_o
  ))
  else $error("%m: direction record without a tile that needs one, or of other sizes");

  // The record's header is the header of the tile it came from (the oldest tile that needs one).
  a_rep_hdr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qr_rep_valid_o |-> (recs_q.size() != 0) && qr_rep_hdr_o == recs_q[0]
      && qr_rep_hdr_o.kind == TILE_H && !qr_rep_hdr_o.group_last)
  else $error("%m: direction record header is not that of its tile");

endmodule

bind vtm_qr_engine vtm_qr_engine_chk u_vtm_qr_engine_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tb_qr_valid_i  (tb_qr_valid_i),
    .tb_qr_ready_o  (tb_qr_ready_o),
    .tb_qr_data_i   (tb_qr_data_i),
    .qr_dist_valid_o(qr_dist_valid_o),
    .qr_dist_ready_i(qr_dist_ready_i),
    .qr_dist_data_o (qr_dist_data_o),
    .qr_rep_valid_o (qr_rep_valid_o),
    .qr_rep_ready_i (qr_rep_ready_i),
    .qr_rep_rec_o   (qr_rep_rec_o),
    .qr_rep_hdr_o   (qr_rep_hdr_o)
);
