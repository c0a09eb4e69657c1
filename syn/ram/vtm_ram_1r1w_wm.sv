// vtm_ram_1r1w_wm (layout flow view): replaces rtl/common/vtm_ram_1r1w_wm.sv in the layout flow
//   only; same parameters, ports and behaviour (see that file); also the body of vtm_ram_1r1w
//   (rtl/common/vtm_ram_1r1w.sv, read by the flow as it is: MASKED = 0, mask tied high).
// Function: an array of up to MacroMinBits (4,096) bits stays in flops, as in the behavioural
//   model. A larger one becomes columns of the asap7 platform's 1R1W register-file macro, side
//   by side, each column holding MacroW bits of every word: fakeregfile_32x46 up to 32 words,
//   fakeregfile_64x64 up to 64, fakeregfile_128x64 up to 128. A deeper array is split by depth
//   into banks of 128 words (address bits above the low 7 select the bank): a write or read
//   enables only its bank's macros, and the bank of the last read, registered with it, selects
//   the bank's read data. The write mask goes to the macros' per-bit write mask (wmask_in), pad
//   bits of the last column masked off; with MASKED = 0 every wmask_in bit is high (unused
//   macro bits are written with zero and not read) and the flops write the whole word.
// Latency: one cycle read, as the behavioural model; the macro's clock-to-output delay (and, for
//   a banked array, the bank multiplexer) lands in the first stage after the read, which the
//   timing runs measure. rdata_o holds until the next read: only the bank read changes its
//   output, and the bank select changes only with a read.
// Handshakes: none. No reset: the contents are undefined until written.
module vtm_ram_1r1w_wm #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    parameter  bit          MASKED = 1'b1,
    localparam int          AddrW  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // Write port
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wmask_i,
    input  logic [WIDTH-1:0] wdata_i,
    // Read port
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned MacroMinBits = 4096;
  localparam int unsigned Bits = WIDTH * DEPTH;
  localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MacroW = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAw = $clog2(MacroDepth);
  localparam int unsigned Cols = (WIDTH + MacroW - 1) / MacroW;
  // Depth split: banks of MacroDepth words; BankW address bits select one (1 when unbanked, so
  // that the select signals keep a legal width; they are unused then).
  localparam int unsigned Banks = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

  if (WIDTH < 1) begin : gen_width_check
    $error("vtm_ram_1r1w_wm: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : gen_depth_check
    $error("vtm_ram_1r1w_wm: DEPTH must be at least 2");
  end

  if (Bits <= MacroMinBits) begin : gen_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    if (MASKED) begin : gen_masked
      always_ff @(posedge clk_i) begin
        if (we_i) begin
          mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
        end
      end
    end else begin : gen_unmasked
      always_ff @(posedge clk_i) begin
        if (we_i) begin
          mem_q[waddr_i] <= wdata_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macro
    logic [Cols*MacroW-1:0] wdata_pad;
    logic [Cols*MacroW-1:0] wmask_pad;
    logic [Cols*MacroW-1:0] bank_rdata[Banks];
    logic [    MacroAw-1:0] waddr_pad;
    logic [    MacroAw-1:0] raddr_pad;
    logic [      Banks-1:0] wbank_en;
    logic [      Banks-1:0] rbank_en;
    logic [      BankW-1:0] rbank_sel;

    assign wdata_pad = (Cols * MacroW)'(wdata_i);
    assign wmask_pad = MASKED ? (Cols * MacroW)'(wmask_i) : '1;
    assign waddr_pad = MacroAw'(waddr_i);
    assign raddr_pad = MacroAw'(raddr_i);

    // Bank enables: one-hot decode of the address bits above the macro's.
    if (Banks > 1) begin : gen_bank_dec
      always_comb begin
        wbank_en = '0;
        rbank_en = '0;
        wbank_en[waddr_i[AddrW-1:MacroAw]] = we_i;
        rbank_en[raddr_i[AddrW-1:MacroAw]] = re_i;
      end

      // Bank of the last read, loaded with the read (datapath register: no reset, the read
      // data is undefined until the first read anyway).
      logic [BankW-1:0] rbank_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rbank_q <= BankW'(raddr_i[AddrW-1:MacroAw]);
        end
      end

      assign rbank_sel = rbank_q;
    end else begin : gen_one_bank
      assign wbank_en  = we_i;
      assign rbank_en  = re_i;
      assign rbank_sel = '0;
    end

    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      for (genvar c = 0; c < Cols; c++) begin : gen_col
        if (MacroDepth == 32) begin : gen_rf32
          fakeregfile_32x46 u_macro (
              .rdata_out(bank_rdata[b][c*MacroW+:MacroW]),
              .raddr_in (raddr_pad),
              .ren_in   (rbank_en[b]),
              .rclk     (clk_i),
              .wdata_in (wdata_pad[c*MacroW+:MacroW]),
              .waddr_in (waddr_pad),
              .wen_in   (wbank_en[b]),
              .wmask_in (wmask_pad[c*MacroW+:MacroW]),
              .wclk     (clk_i)
          );
        end else if (MacroDepth == 64) begin : gen_rf64
          fakeregfile_64x64 u_macro (
              .rdata_out(bank_rdata[b][c*MacroW+:MacroW]),
              .raddr_in (raddr_pad),
              .ren_in   (rbank_en[b]),
              .rclk     (clk_i),
              .wdata_in (wdata_pad[c*MacroW+:MacroW]),
              .waddr_in (waddr_pad),
              .wen_in   (wbank_en[b]),
              .wmask_in (wmask_pad[c*MacroW+:MacroW]),
              .wclk     (clk_i)
          );
        end else begin : gen_rf128
          fakeregfile_128x64 u_macro (
              .rdata_out(bank_rdata[b][c*MacroW+:MacroW]),
              .raddr_in (raddr_pad),
              .ren_in   (rbank_en[b]),
              .rclk     (clk_i),
              .wdata_in (wdata_pad[c*MacroW+:MacroW]),
              .waddr_in (waddr_pad),
              .wen_in   (wbank_en[b]),
              .wmask_in (wmask_pad[c*MacroW+:MacroW]),
              .wclk     (clk_i)
          );
        end
      end
    end

    assign rdata_o = bank_rdata[rbank_sel][WIDTH-1:0];
  end

endmodule
