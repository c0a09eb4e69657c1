// wrdma_job: one job as the job-manager model runs it: context, sizes, LLR area, dispatch
// progress, kill plan and state, status write-back.
class wrdma_job;
  int unsigned id;
  int unsigned ctx;
  int unsigned ring;
  int unsigned nt;
  int unsigned m;
  int unsigned nbytes;  // NT * m
  int unsigned nvec;
  bit [AXI_AW-1:0] base;
  bit status_wb;
  bit [15:0] tag;
  int abort_at;  // vector index after which the job is aborted, or -1
  // Progress
  longint unsigned t_start;
  int unsigned next_v;
  int unsigned dispatched;
  int unsigned accepted;
  int unsigned retired;
  bit stopped;  // no more tiles
  bit kill_pending;
  longint unsigned t_kill;
  bit killed;  // kill mask bit set
  int unsigned post_kill_tiles;
  bit wr_err;
  bit rd_err;
  bit aborted;
  bit completed;
  bit clr_pending;
  longint unsigned t_clr;
  bit mask_clear;
  wrdma_status st;
  bit freed;

  function bit [AXI_AW-1:0] vec_addr(int unsigned v);
    return base + AXI_AW'(v * nbytes);
  endfunction

  function string sprint();
    return $sformatf("job#%0d ctx=%0d nt=%0d m=%0d V=%0d base=0x%010h", id, ctx, nt, m, nvec, base);
  endfunction
endclass
