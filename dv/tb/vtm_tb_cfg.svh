// vtm_tb_cfg: configuration of one run: the shipped configuration of the block under test (the
// integration chapter's table) and the knobs of the memory model and the test.
class vtm_tb_cfg;
  // Block configuration
  bit testchip;
  int unsigned num_qr;
  int unsigned num_lanes;
  int unsigned k_max;
  vtm_mod_e mod_max;
  int unsigned num_rings;
  int unsigned axi_dw;
  int unsigned trace_depth;
  int unsigned reorder_depth;
  // AXI memory: latency from AR to the first R beat and from the last W beat to B, in core
  // cycles, plus a random extra of 0 .. jitter; ready and valid probabilities in percent.
  int unsigned rd_latency = 40;
  int unsigned wr_latency = 40;
  int unsigned rd_jitter = 8;
  int unsigned wr_jitter = 8;
  int unsigned arready_pct = 80;
  int unsigned awready_pct = 80;
  int unsigned wready_pct = 80;
  int unsigned rvalid_pct = 85;
  int unsigned bvalid_pct = 85;
  bit rd_reorder = 1;  // responses out of order across IDs
  bit rd_interleave = 1;  // read data interleaved across IDs
  bit wr_reorder = 1;
  // Test
  int unsigned seed = 1;
  longint unsigned watchdog_cycles = 2_000_000;
  int unsigned irq_lat_max = 32;  // status write B response to interrupt, core cycles
  int unsigned apb_timeout = 200;  // APB cycles per transfer

  function new(bit testchip_i);
    testchip = testchip_i;
    if (testchip) begin
      num_qr = 1;
      num_lanes = 1;
      k_max = 4;
      mod_max = MOD_QAM64;
      num_rings = 2;
      axi_dw = 64;
      trace_depth = 64;
      reorder_depth = 16;
    end else begin
      num_qr = 2;
      num_lanes = 4;
      k_max = 16;
      mod_max = MOD_QAM256;
      num_rings = 8;
      axi_dw = 128;
      trace_depth = 2048;
      reorder_depth = 128;
    end
  endfunction

  function int unsigned beat_bytes();
    return axi_dw / 8;
  endfunction

  // The memory answers every request at once and at the fixed latency.
  function void no_backpressure();
    rd_jitter   = 0;
    wr_jitter   = 0;
    arready_pct = 100;
    awready_pct = 100;
    wready_pct  = 100;
    rvalid_pct  = 100;
    bvalid_pct  = 100;
  endfunction

  // CONFIG register value, from the register chapter's field list.
  function bit [31:0] config_value();
    bit [31:0] v;
    v = '0;
    v[3:0] = 4'(num_qr);
    v[7:4] = 4'(num_lanes);
    v[12:8] = 5'(k_max);
    v[14:13] = 2'(mod_max);
    v[19:16] = 4'(num_rings);
    v[23:20] = 4'($clog2(axi_dw / 8));
    v[31:24] = 8'($clog2(trace_depth));
    return v;
  endfunction

  function string name();
    return testchip ? "test-chip" : "macro-cell";
  endfunction
endclass
