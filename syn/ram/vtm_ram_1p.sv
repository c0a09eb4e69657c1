// vtm_ram_1p (layout flow view): replaces rtl/common/vtm_ram_1p.sv in the layout flow only; same
//   parameters, ports and behaviour (see that file).
// Function: an array of up to MacroMinBits (4,096) bits stays in flops, as in the behavioural
//   model. A larger one becomes columns of the asap7 platform's single-port RAM macro, side by
//   side, each column holding MacroW bits of every word: fakeram7_256x32 up to 256 words,
//   fakeram7_2048x39 up to 2,048. A deeper array is refused at elaboration. The macro has no
//   write mask, as the wrapper; unused macro bits are written with zero and not read.
// Latency: one cycle read, as the behavioural model; rdata_o keeps its value after a write.
// Handshakes: none. No reset: the contents are undefined until written.
module vtm_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // Access port
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned MacroMinBits = 4096;
  localparam int unsigned Bits = WIDTH * DEPTH;
  localparam int unsigned MacroDepth = (DEPTH <= 256) ? 256 : 2048;
  localparam int unsigned MacroW = (MacroDepth == 256) ? 32 : 39;
  localparam int unsigned MacroAw = $clog2(MacroDepth);
  localparam int unsigned Cols = (WIDTH + MacroW - 1) / MacroW;

  if (WIDTH < 1) begin : gen_width_check
    $error("vtm_ram_1p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : gen_depth_check
    $error("vtm_ram_1p: DEPTH must be at least 2");
  end
  if ((Bits > MacroMinBits) && (DEPTH > 2048)) begin : gen_macro_check
    $error("vtm_ram_1p: no single-port macro mapping for more than 2048 words");
  end

  if (Bits <= MacroMinBits) begin : gen_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macro
    logic [Cols*MacroW-1:0] wdata_pad;
    logic [Cols*MacroW-1:0] rdata_pad;
    logic [    MacroAw-1:0] addr_pad;

    assign wdata_pad = (Cols * MacroW)'(wdata_i);
    assign addr_pad  = MacroAw'(addr_i);

    for (genvar c = 0; c < Cols; c++) begin : gen_col
      if (MacroDepth == 256) begin : gen_ram256
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i),
            .we_in  (we_i),
            .addr_in(addr_pad),
            .wd_in  (wdata_pad[c*MacroW+:MacroW]),
            .rd_out (rdata_pad[c*MacroW+:MacroW])
        );
      end else begin : gen_ram2048
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i),
            .we_in  (we_i),
            .addr_in(addr_pad),
            .wd_in  (wdata_pad[c*MacroW+:MacroW]),
            .rd_out (rdata_pad[c*MacroW+:MacroW])
        );
      end
    end

    assign rdata_o = rdata_pad[WIDTH-1:0];
  end

endmodule
