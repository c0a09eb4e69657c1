// rddma_driver: plays the job manager and the register file on the unit's inputs.
// Function:
//   - Sends cfg.n_cmds random fetch commands: descriptor fetches (64 bytes at a 64-byte aligned
//     address) and tile fetches (any multiple of 4 bytes, 4 .. 4096, at any multiple of 4:
//     tile-shaped H, y-run and y-vector fetches with their slot elements, and short, medium,
//     long and 4 KB fetches with random elements), with addresses anywhere, close before a 4 KB
//     boundary, close below 2^40 (the fetch may wrap to address 0) or beat aligned. Valid and
//     the command are held until ready; a cycle without a command is random (cmd_idle_pct),
//     and so are pauses of 20 .. 200 cycles (cmd_pause_pm); random values while valid is low.
//   - Descriptor ready: high with the phase's probability, with stalls of random length.
//   - AXI_ATTR: ARCACHE and ARPROT change at random cycles.
class rddma_driver;
  virtual tb_rddma_if vif;
  rddma_cfg cfg;
  rddma_rng rng;
  int unsigned n_sent;
  bit active;
  int unsigned ready_p;
  int unsigned stall_left;
  int unsigned pause_left;

  function new(virtual tb_rddma_if vif, rddma_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    rng = new(64'(cfg.seed) * 64'd7 + 64'd5);
    n_sent = 0;
    active = 0;
    stall_left = 0;
    pause_left = 0;
    ready_p = 100;
  endfunction

  function bit done();
    return (n_sent == cfg.n_cmds) && !active;
  endfunction

  function bit [AXI_AW-1:0] rand_addr();
    return AXI_AW'(rng.next());
  endfunction

  function int unsigned pick4(int unsigned w0, int unsigned w1, int unsigned w2, int unsigned w3,
                              int unsigned w4 = 0);
    int unsigned r;
    r = rng.range(0, w0 + w1 + w2 + w3 + w4 - 1);
    if (r < w0) return 0;
    if (r < w0 + w1) return 1;
    if (r < w0 + w1 + w2) return 2;
    if (r < w0 + w1 + w2 + w3) return 3;
    return 4;
  endfunction

  // Address of a fetch of nbytes, aligned to align bytes (4 or 64).
  function bit [AXI_AW-1:0] gen_addr(int unsigned nbytes, int unsigned align);
    bit [AXI_AW-1:0] a;
    int unsigned span;
    case (pick4(
        cfg.w_any, cfg.w_page, cfg.w_top, cfg.w_aligned
    ))
      0: a = rand_addr();
      1: begin
        // up to the fetch's length (plus two beats) before a 4 KB boundary
        span = (nbytes + 2 * cfg.bb) / align;
        if (span > 4096 / align) span = 4096 / align;
        a = AXI_AW'((rand_addr() & ~AXI_AW'(4095)) - AXI_AW'(align * rng.range(1, span)));
      end
      2: a = AXI_AW'(-AXI_AW'(align * rng.range(1, 4096 / align + 64)));
      default: a = rand_addr() & ~AXI_AW'(cfg.bb - 1);
    endcase
    return a & ~AXI_AW'(align - 1);
  endfunction

  function vtm_fetch_cmd_t gen();
    vtm_fetch_cmd_t c;
    int unsigned nt;
    int unsigned nr;
    int unsigned nbytes;
    int unsigned elem;
    c = vtm_fetch_cmd_t'({rng.next(), rng.next()});
    c.ctx = CTX_W'(rng.next());
    c.ring = RING_W'(rng.next());
    if (rng.pct(cfg.desc_pct)) begin
      c.dest   = FETCH_DESC;
      c.nbytes = FETCH_LEN_W'(64);
      c.addr   = gen_addr(64, 64);
      return c;
    end
    c.dest = FETCH_TILE;
    c.engine = QR_IDX_W'(rng.range(0, cfg.num_qr - 1));
    c.slot = TB_SLOT_W'(rng.next());
    elem = rng.range(0, (1 << TB_ELEM_W) - 1);
    case (pick4(
        cfg.w_shape, cfg.w_small, cfg.w_medium, cfg.w_large, cfg.w_max
    ))
      0: begin
        nt = rng.range(1, NT_MAX);
        nr = rng.range(nt, NR_MAX);
        case (rng.range(
            0, 2
        ))
          0: begin  // H
            nbytes = nr * nt * 4;
            elem   = 0;
          end
          1: begin  // y run
            nbytes = rng.range(1, Y_PER_TILE) * nr * 4;
            elem   = TB_Y_OFFSET;
          end
          default: begin  // one y vector
            nbytes = nr * 4;
            elem   = TB_Y_OFFSET + rng.range(0, Y_PER_TILE - 1) * nr;
          end
        endcase
      end
      1: nbytes = 4 * rng.range(1, 16);
      2: nbytes = 4 * rng.range(1, 256);
      3: nbytes = 4 * rng.range(257, 1023);
      default: nbytes = 4096;
    endcase
    c.nbytes = FETCH_LEN_W'(nbytes);
    c.elem   = TB_ELEM_W'(elem);
    c.addr   = gen_addr(nbytes, 4);
    return c;
  endfunction

  function void reset();
    if (active) n_sent--;  // offered, not taken: sent again after the reset
    active = 0;
    vif.cmd_valid <= 1'b0;
    vif.cmd <= vtm_fetch_cmd_t'({rng.next(), rng.next()});
    vif.desc_ready <= 1'b0;
  endfunction

  function void step(longint unsigned now);
    if (!vif.rst_n) begin
      reset();
      return;
    end
    if ((now % cfg.phase_len) == 0) ready_p = rng.range(cfg.desc_ready_lo, cfg.desc_ready_hi);
    // Command port
    if (active && vif.cmd_ready === 1'b1) active = 0;
    if (!active && pause_left == 0 && rng.permille(cfg.cmd_pause_pm)) begin
      pause_left = rng.range(20, 200);
    end
    if (pause_left > 0) pause_left--;
    if (!active) begin
      if (n_sent < cfg.n_cmds && pause_left == 0 && !rng.pct(cfg.cmd_idle_pct)) begin
        vif.cmd_valid <= 1'b1;
        vif.cmd <= gen();
        active = 1;
        n_sent++;
      end else begin
        vif.cmd_valid <= 1'b0;
        vif.cmd <= vtm_fetch_cmd_t'({rng.next(), rng.next()});
      end
    end
    // Descriptor ready
    if (stall_left > 0) begin
      stall_left--;
      vif.desc_ready <= 1'b0;
    end else if (cfg.desc_stall_pm != 0 && rng.permille(cfg.desc_stall_pm)) begin
      stall_left = rng.range(cfg.desc_stall_min, cfg.desc_stall_max);
      vif.desc_ready <= 1'b0;
    end else begin
      vif.desc_ready <= rng.pct(ready_p);
    end
    // AXI_ATTR
    if (rng.permille(cfg.attr_change_pm)) begin
      vif.arcache_reg <= 4'(rng.next());
      vif.arprot_reg  <= 3'(rng.next());
    end
  endfunction
endclass
