// rddma_cfg: the knobs of one read DMA test: bus width, command mix, the AXI subordinate's
// timing and error injection, the descriptor consumer's back-pressure, and what the test must
// have seen at the end.
class rddma_cfg;
  string name;
  int unsigned seed;
  int unsigned dw;  // AXI_DW of the build
  int unsigned lanes;  // 32-bit lanes per beat
  int unsigned bb;  // bytes per beat
  int unsigned num_qr;

  // Commands
  int unsigned n_cmds;
  int unsigned desc_pct;  // descriptor fetches among the commands
  int unsigned cmd_idle_pct;  // chance that no command is offered in a cycle
  int unsigned cmd_pause_pm;  // chance per command of a pause of 20 .. 200 cycles before it
  // Tile fetch length mix (weights): tile-shaped (H, y run, y vector), 4..64 bytes,
  // 4..1024 bytes, 1028..4092 bytes, exactly 4096 bytes
  int unsigned w_shape;
  int unsigned w_small;
  int unsigned w_medium;
  int unsigned w_large;
  int unsigned w_max;
  // Address mix (weights): anywhere, close before a 4 KB boundary, close below 2^40,
  // beat aligned anywhere
  int unsigned w_any;
  int unsigned w_page;
  int unsigned w_top;
  int unsigned w_aligned;

  // AXI subordinate
  int unsigned arready_lo;  // ARREADY probability, percent, drawn per phase in lo .. hi
  int unsigned arready_hi;
  int unsigned rvalid_lo;  // probability of offering an available R beat, percent
  int unsigned rvalid_hi;
  int unsigned lat_min;  // cycles from AR to the first R beat of the burst
  int unsigned lat_max;
  bit interleave;  // R beats of different IDs interleave beat by beat
  bit reorder;  // any burst whose latency has passed may answer, not only the oldest
  int unsigned phase_len;  // cycles between new draws of the phase probabilities

  // Response map of the memory (per beat address): SLVERR/DECERR per beat, per 512-byte region,
  // EXOKAY on good beats (per mille)
  int unsigned err_beat_pm;
  int unsigned err_region_pm;
  int unsigned exokay_pm;

  // Descriptor consumer
  int unsigned desc_ready_lo;  // percent, drawn per phase
  int unsigned desc_ready_hi;
  int unsigned desc_stall_pm;  // chance per cycle to start a stall of desc_stall_len cycles
  int unsigned desc_stall_min;
  int unsigned desc_stall_max;

  // Resets under traffic: chance per cycle (per mille), length in cycles
  int unsigned reset_pm;
  int unsigned reset_min;
  int unsigned reset_max;

  // AXI_ATTR changes (per mille per cycle)
  int unsigned attr_change_pm;

  // Checks
  bit check_latency;  // every beat and error pulse within lat_bound cycles of its R beat
  int unsigned lat_bound;
  bit need_full_ids;  // the test must see 16 bursts in flight
  bit need_errors;  // the test must see error beats and pulses
  bit need_bp;  // the test must see RREADY low under descriptor back-pressure
  int unsigned need_resets;  // resets the test must have applied

  function new(string name, int unsigned seed, int unsigned dw, int unsigned num_qr);
    this.name = name;
    this.seed = seed;
    this.dw = dw;
    this.num_qr = num_qr;
    lanes = dw / 32;
    bb = dw / 8;
    n_cmds = 600;
    desc_pct = 25;
    cmd_idle_pct = 20;
    cmd_pause_pm = 20;
    w_shape = 40;
    w_small = 25;
    w_medium = 20;
    w_large = 10;
    w_max = 5;
    w_any = 40;
    w_page = 40;
    w_top = 5;
    w_aligned = 15;
    arready_lo = 30;
    arready_hi = 100;
    rvalid_lo = 40;
    rvalid_hi = 100;
    lat_min = 5;
    lat_max = 65;
    interleave = 1;
    reorder = 1;
    phase_len = 700;
    err_beat_pm = 0;
    err_region_pm = 0;
    exokay_pm = 0;
    desc_ready_lo = 100;
    desc_ready_hi = 100;
    desc_stall_pm = 0;
    desc_stall_min = 0;
    desc_stall_max = 0;
    reset_pm = 0;
    reset_min = 1;
    reset_max = 4;
    attr_change_pm = 3;
    check_latency = 1;
    lat_bound = 2;
    need_full_ids = 0;
    need_errors = 0;
    need_bp = 0;
    need_resets = 0;
  endfunction
endclass
