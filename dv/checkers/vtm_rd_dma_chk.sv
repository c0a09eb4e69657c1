// vtm_rd_dma_chk: concurrent assertions on vtm_rd_dma, bound into every instance.
// Function: handshake rules on the fetch command, AR, R and descriptor interfaces; AXI4 rules at
//   the read ports (INCR, full-width beats, at most 16 beats, no 4 KB crossing, an ARID is not
//   reused while its burst is outstanding, R only for outstanding IDs, RLAST on the burst's last
//   beat); fetch command legality; one-hot tile-beat valid; the read-ID table offers a free ID.
module vtm_rd_dma_chk
  import vtm_pkg::*;
#(
    parameter int unsigned AXI_DW = 128,
    parameter int unsigned NUM_QR = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            jm_rd_fetch_valid_i,
    input logic                            jm_rd_fetch_ready_o,
    input vtm_fetch_cmd_t                  jm_rd_fetch_i,
    input logic                            rd_jm_desc_valid_o,
    input logic                            rd_jm_desc_ready_i,
    input vtm_desc_beat_t                  rd_jm_desc_beat_o,
    input logic           [    AXI_DW-1:0] rd_jm_desc_data_o,
    input logic                            rd_jm_err_valid_o,
    input logic           [    NUM_QR-1:0] rd_tb_valid_o,
    input logic           [ AXI_RID_W-1:0] m_axi_arid_o,
    input logic           [    AXI_AW-1:0] m_axi_araddr_o,
    input logic           [           7:0] m_axi_arlen_o,
    input logic           [           2:0] m_axi_arsize_o,
    input logic           [           1:0] m_axi_arburst_o,
    input logic           [           3:0] m_axi_arcache_o,
    input logic           [           2:0] m_axi_arprot_o,
    input logic                            m_axi_arvalid_o,
    input logic                            m_axi_arready_i,
    input logic           [ AXI_RID_W-1:0] m_axi_rid_i,
    input logic           [    AXI_DW-1:0] m_axi_rdata_i,
    input logic           [           1:0] m_axi_rresp_i,
    input logic                            m_axi_rlast_i,
    input logic                            m_axi_rvalid_i,
    input logic                            m_axi_rready_o,
    // Internal: the splitter's allocation strobe and the offered ID, the table's free IDs
    input logic                            split_tab_alloc,
    input logic           [ AXI_RID_W-1:0] tab_split_id,
    input logic           [AXI_RD_IDS-1:0] tab_free_ids
);

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned OffW = unsigned'($clog2(BeatBytes));

  logic [AXI_RD_IDS-1:0]      id_busy_q;
  logic [AXI_RD_IDS-1:0][7:0] id_len_q;
  logic [AXI_RD_IDS-1:0][7:0] id_beat_q;
  logic                       ar_fire;
  logic                       r_fire;
  logic [          12:0]      ar_end;

  assign ar_fire = m_axi_arvalid_o & m_axi_arready_i;
  assign r_fire  = m_axi_rvalid_i & m_axi_rready_o;
  assign ar_end  = 13'(m_axi_araddr_o[11:0]) + 13'((m_axi_arlen_o + 8'd1) * 8'(BeatBytes));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
      id_len_q  <= '0;
      id_beat_q <= '0;
    end else begin
      if (r_fire) begin
        id_beat_q[m_axi_rid_i] <= id_beat_q[m_axi_rid_i] + 8'd1;
        if (m_axi_rlast_i) begin
          id_busy_q[m_axi_rid_i] <= 1'b0;
        end
      end
      if (ar_fire) begin
        id_busy_q[m_axi_arid_o] <= 1'b1;
        id_len_q[m_axi_arid_o]  <= m_axi_arlen_o;
        id_beat_q[m_axi_arid_o] <= 8'd0;
      end
    end
  end

  vtm_hs_chk #(
      .WIDTH($bits(vtm_fetch_cmd_t))
  ) u_cmd_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(jm_rd_fetch_valid_i),
      .ready_i(jm_rd_fetch_ready_o),
      .data_i (jm_rd_fetch_i)
  );

  vtm_hs_chk #(
      .WIDTH(AXI_RID_W + AXI_AW + 8 + 3 + 2 + 4 + 3)
  ) u_ar_hs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(m_axi_arvalid_o),
      .ready_i(m_axi_arready_i),
      .data_i({
        m_axi_arid_o,
        m_axi_araddr_o,
        m_axi_arlen_o,
        m_axi_arsize_o,
        m_axi_arburst_o,
        m_axi_arcache_o,
        m_axi_arprot_o
      })
  );

  vtm_hs_chk #(
      .WIDTH(AXI_RID_W + AXI_DW + 2 + 1)
  ) u_r_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(m_axi_rvalid_i),
      .ready_i(m_axi_rready_o),
      .data_i ({m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i})
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_desc_beat_t) + AXI_DW)
  ) u_desc_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rd_jm_desc_valid_o),
      .ready_i(rd_jm_desc_ready_i),
      .data_i ({rd_jm_desc_beat_o, rd_jm_desc_data_o})
  );

  // Fetch command legality (the job manager's obligations).
  a_cmd_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jm_rd_fetch_valid_i |->
      (jm_rd_fetch_i.nbytes != '0) && (jm_rd_fetch_i.nbytes[1:0] == 2'b00) &&
      (jm_rd_fetch_i.nbytes <= FETCH_LEN_W'(AXI_4KB)) && (jm_rd_fetch_i.addr[1:0] == 2'b00))
  else $error("%m: fetch command length or address not a legal multiple of 4");

  a_cmd_desc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jm_rd_fetch_valid_i && (jm_rd_fetch_i.dest == FETCH_DESC) |->
      (jm_rd_fetch_i.addr[5:0] == 6'd0) && (jm_rd_fetch_i.nbytes[5:0] == 6'd0))
  else $error("%m: descriptor fetch not whole 64-byte aligned descriptors");

  // AXI4 read address rules.
  a_ar_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |->
      (m_axi_arlen_o < 8'(AXI_BURST_MAX)) && (m_axi_arsize_o == 3'(OffW)) &&
      (m_axi_arburst_o == AXI_BURST_INCR) && (m_axi_araddr_o[OffW-1:0] == '0))
  else $error("%m: AR burst length, size, type or alignment illegal");

  a_ar_4kb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |->
      (ar_end <= 13'(AXI_4KB)))
  else $error("%m: AR burst crosses a 4 KB boundary");

  a_ar_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !id_busy_q[m_axi_arid_o])
  else $error("%m: ARID reused while its burst is outstanding");

  a_r_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> id_busy_q[m_axi_rid_i])
  else $error("%m: R beat for an ID with no outstanding burst");

  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |->
      (m_axi_rlast_i == (id_beat_q[m_axi_rid_i] == id_len_q[m_axi_rid_i])))
  else $error("%m: RLAST not on the burst's last beat");

  // Unit outputs and internals.
  a_tb_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_tb_valid_o))
  else $error("%m: tile beat valid for more than one engine");

  a_err_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rd_jm_err_valid_o))
  else $error("%m: error pulse is X");

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_tab_alloc |->
      tab_free_ids[tab_split_id])
  else $error("%m: burst allocated to a read ID that is not free");

endmodule
