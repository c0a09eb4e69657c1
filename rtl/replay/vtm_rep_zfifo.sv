// vtm_rep_zfifo: in-order delay store of the rotation replay's z stage: holds a finished row's
//   z from the cycle its last pass ends until the vector's last row is final.
// Function: DEPTH entries in a vtm_ram_1r1w; wr_i writes wdata_i at the write pointer, rd_i
//   reads the entry at the read pointer into rdata_o (held until the next read); each pointer
//   advances with its operation. Rows are written and read in vector order, at most one every
//   REP_BEATS cycles each and a fixed time apart, so DEPTH (the vectors in between, plus one)
//   entries never overflow and a read always finds its row; no full or empty flags. The
//   pointers wrap from DEPTH - 1 to 0, so DEPTH need not be a power of two.
// Latency: one cycle from rd_i to rdata_o. Handshakes: none.
module vtm_rep_zfifo #(
    parameter  int unsigned DEPTH = 2,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned PtrW  = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Write
    input  logic             wr_i,
    input  logic [WIDTH-1:0] wdata_i,
    // Read
    input  logic             rd_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam logic [PtrW-1:0] PtrOne = PtrW'(1);
  localparam logic [PtrW-1:0] PtrLast = PtrW'(DEPTH - 1);

  if (DEPTH < 2) begin : gen_depth_check
    $error("vtm_rep_zfifo: DEPTH must be at least 2");
  end

  function automatic logic [PtrW-1:0] ptr_inc(input logic [PtrW-1:0] p);
    return (p == PtrLast) ? '0 : p + PtrOne;
  endfunction

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (wr_i) begin
        wr_ptr_q <= ptr_inc(wr_ptr_q);
      end
      if (rd_i) begin
        rd_ptr_q <= ptr_inc(rd_ptr_q);
      end
    end
  end

  // A pointer at or above DEPTH (only the state before the first reset, when DEPTH is not a
  // power of two) never reaches the RAM: the access is dropped.
  logic wr_ok;
  logic rd_ok;

  assign wr_ok = wr_i && (wr_ptr_q <= PtrLast);
  assign rd_ok = rd_i && (rd_ptr_q <= PtrLast);

  vtm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (wr_ok),
      .waddr_i(wr_ptr_q),
      .wdata_i(wdata_i),
      .re_i   (rd_ok),
      .raddr_i(rd_ptr_q),
      .rdata_o(rdata_o)
  );

endmodule
