// vtm_dbg_regs: software's view of the debug windows (register chapter, "Performance counters",
// "Trace", "Capture" and their programming sequences), over the register driver, which checks
// PSLVERR of every access against the map: which counter indices are mapped in this
// configuration, the trace read-out, the capture read-out.
typedef struct {
  bit [31:0] ts;
  bit [3:0]  kind;
  bit [2:0]  ring;
  bit        engine;
  bit [15:0] tag;
  bit [19:0] arg;
  bit [31:0] d1;
  bit [31:0] d2;
} vtm_trc_entry_t;

class vtm_dbg_regs;
  vtm_reg_driver regs;
  vtm_tb_cfg cfg;

  function new(vtm_reg_driver regs_i, vtm_tb_cfg cfg_i);
    regs = regs_i;
    cfg  = cfg_i;
  endfunction

  // Counter index i is mapped in this configuration (register chapter's counter tables).
  function bit cnt_mapped(int unsigned i);
    int unsigned e;
    int unsigned l;
    if (i < CNT_ENGINE_BASE) return i != 15;
    if (i < CNT_LANE_BASE) begin
      e = (i - CNT_ENGINE_BASE) / CNT_ENGINE_STRIDE;
      return e < cfg.num_qr && (i - CNT_ENGINE_BASE) % CNT_ENGINE_STRIDE < CNT_E_NUM;
    end
    if (i >= CNT_NUM) return 0;
    if (i >= CNT_RING_BASE) return (i - CNT_RING_BASE) / CNT_RING_STRIDE < cfg.num_rings;
    l = (i - CNT_LANE_BASE) / CNT_LANE_STRIDE;
    return l < cfg.num_lanes && (i - CNT_LANE_BASE) % CNT_LANE_STRIDE < CNT_L_NUM;
  endfunction

  function bit [APB_AW-1:0] cnt_addr(int unsigned i);
    return REG_CNT0 + APB_AW'(4 * i);
  endfunction

  function int unsigned eng_idx(int unsigned e, int unsigned n);
    return CNT_ENGINE_BASE + CNT_ENGINE_STRIDE * e + n;
  endfunction

  function int unsigned lane_idx(int unsigned l, int unsigned n);
    return CNT_LANE_BASE + CNT_LANE_STRIDE * l + n;
  endfunction

  // Every counter index (PSLVERR as mapped; unmapped ones read 0 with it).
  task cnt_read_all(output bit [31:0] v[CNT_NUM]);
    for (int unsigned i = 0; i < CNT_NUM; i++) regs.rd(cnt_addr(i), v[i], !cnt_mapped(i));
  endtask

  task cnt_read_ovf(output bit [31:0] o[3]);
    regs.rd(REG_CNT_OVF0, o[0]);
    regs.rd(REG_CNT_OVF1, o[1]);
    regs.rd(REG_CNT_OVF2, o[2]);
  endtask

  task cnt_ctrl(bit run, bit clear);
    regs.wr(REG_CNT_CTRL, {30'b0, clear, run});
  endtask

  // Trace read-out sequence: EN = 0, status and count, entries from the oldest. The entries'
  // TRACE_DATA0 - 2 reads go back to back (one run of APB reads, each checked for PSLVERR 0).
  task trace_readout(output vtm_trc_entry_t e[$], output bit [31:0] status, output bit [31:0] count,
                     output bit [31:0] wptr, output bit [31:0] dropped, input bit [31:0] ctrl_keep);
    vtm_trc_entry_t t;
    bit [APB_AW-1:0] addr[$];
    bit [31:0] data[$];
    bit err[$];
    bit ok;
    int unsigned n;
    int unsigned nerr;
    regs.wr(REG_TRACE_CTRL, ctrl_keep & ~32'h1);
    repeat (40) @(regs.ctl.cb);  // the event queue empties within a few cycles
    regs.rd(REG_TRACE_STATUS, status);
    regs.rd(REG_TRACE_COUNT, count);
    regs.rd(REG_TRACE_WPTR, wptr);
    regs.rd(REG_TRACE_DROPPED, dropped);
    e.delete();
    regs.wr(REG_TRACE_RPTR, status[TRC_STATUS_WRAPPED_BIT] ? wptr : 32'h0);
    n = (count <= cfg.trace_depth) ? count : cfg.trace_depth + 1;
    for (int unsigned i = 0; i < n; i++) begin
      addr.push_back(REG_TRACE_DATA0);
      addr.push_back(REG_TRACE_DATA1);
      addr.push_back(REG_TRACE_DATA2);
    end
    if (n == 0) return;
    regs.apb.rd_seq(addr, data, err, ok);
    nerr = 0;
    foreach (err[i]) if (err[i]) nerr++;
    vtm_tb_report::check(ok && data.size() == addr.size() && nerr == 0, $sformatf(
                         "trace read-out: %0d of %0d TRACE_DATA reads answered, %0d with PSLVERR",
                         data.size(),
                         addr.size(),
                         nerr
                         ));
    for (int unsigned i = 0; 3 * i + 2 < data.size(); i++) begin
      t.ts = data[3*i];
      t.d1 = data[3*i+1];
      t.d2 = data[3*i+2];
      t.kind = t.d1[3:0];
      t.ring = t.d1[6:4];
      t.engine = t.d1[7];
      t.tag = t.d1[31:16];
      t.arg = t.d2[19:0];
      vtm_tb_report::check(
          t.d1[15:8] == 0 && t.d2[31:20] == 0, $sformatf(
          "trace entry %0d: reserved bits set, DATA1 0x%08h DATA2 0x%08h", i, t.d1, t.d2));
      e.push_back(t);
    end
  endtask

  function string trc_str(vtm_trc_entry_t t);
    return $sformatf(
        "kind %0d ring %0d engine %0d tag 0x%04h arg 0x%05h ts %0d",
        t.kind,
        t.ring,
        t.engine,
        t.tag,
        t.arg,
        t.ts
    );
  endfunction
endclass
