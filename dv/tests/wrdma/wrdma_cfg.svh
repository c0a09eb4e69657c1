// wrdma_cfg: knobs of one write DMA unit test: bus width, stimulus (jobs, sizes, placement,
// gaps, status writes, kills), the AXI subordinate (ready probabilities, stalls, B latency,
// injected error responses) and the attributes driven on AXI_ATTR.
class wrdma_cfg;
  int unsigned axi_dw;
  int unsigned beat_bytes;
  int unsigned seed;
  // Jobs: count, vectors per job, sizes (NT range, allowed bits per symbol as a mask of
  // m = 2, 4, 6, 8 in bits 0 .. 3), contexts in use at once, cycles between job starts.
  int unsigned n_jobs = 30;
  int unsigned v_min = 1;
  int unsigned v_max = 80;
  int unsigned nt_min = 1;
  int unsigned nt_max = 4;
  bit [3:0] m_mask = 4'hF;
  int unsigned max_active = 6;
  int unsigned job_gap = 0;
  // Placement: percent of job bases within 64 bytes below a 4 KB page end (else any byte).
  int unsigned page_end_pct = 25;
  // Percent of jobs whose LLR area starts at the byte after the previous job's area.
  int unsigned adjacent_pct = 0;
  // Dispatch: vectors per tile 1 .. tile_max, cycles between tiles 0 .. tile_gap_max, percent
  // of tiles after a long gap (long_gap_min .. long_gap_max cycles, by default 17 .. 40, above
  // the unit's idle close), valid percent.
  int unsigned tile_max = 4;
  int unsigned same_job_pct = 0;  // percent of tiles from the job of the previous tile
  int unsigned tile_gap_max = 3;
  int unsigned long_gap_pct = 3;
  int unsigned long_gap_min = 17;
  int unsigned long_gap_max = 40;
  int unsigned valid_pct = 85;
  int unsigned queue_max = 6;  // vectors dispatched but not yet offered to the unit
  // Status write-back: percent of jobs with flag 1; extra status writes per 1000 cycles.
  int unsigned status_pct = 50;
  int unsigned extra_status_pm = 0;
  int unsigned st_valid_pct = 80;
  // Kills: percent of jobs aborted at a random vector; percent of tiles with a read error
  // (tag.killed, and the job is killed); kill the job on an LLR write error.
  int unsigned abort_pct = 0;
  int unsigned rd_err_pct = 0;
  bit kill_on_err = 1;
  // AXI subordinate.
  int unsigned awready_pct = 80;
  int unsigned wready_pct = 80;
  int unsigned bvalid_pct = 90;
  int unsigned stall_pm = 0;  // per 1000 cycles: start a stall of AWREADY and WREADY
  int unsigned stall_max = 0;
  int unsigned b_lat_min = 1;
  int unsigned b_lat_max = 40;
  bit b_reorder = 1;
  int unsigned err_pct = 0;  // percent of bursts answered SLVERR or DECERR
  // AXI_ATTR
  bit [3:0] awcache;
  bit [2:0] awprot;

  function new(int unsigned axi_dw_i, int unsigned seed_i);
    axi_dw = axi_dw_i;
    beat_bytes = axi_dw_i / 8;
    seed = seed_i;
  endfunction
endclass
