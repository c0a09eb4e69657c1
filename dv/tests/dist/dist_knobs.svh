// dist_knobs: the stimulus settings of one distributor test (rates in per mille per cycle).
// Function: how many tiles, how many concurrent jobs, group and job sizes, how often each input
//   offers a transfer, how often each lane pops and returns a credit, how often the reorder
//   model releases, random stall phases per input and output, the read-error rate, aborts, and
//   which coverage goals the test must reach (among them the cases of the lane choice).
// Latency: none (data holder).
class dist_knobs;
  int unsigned     n_tiles         = 400;  // tiles the job-manager model dispatches in all
  int unsigned     n_streams       = 4;  // jobs in flight at a time (one context each)
  int unsigned     g_max           = 14;  // largest G (subcarriers per H)
  int unsigned     job_max         = 40;  // largest job (vectors)
  int unsigned     backlog_max     = 12;  // tiles dispatched and not yet sent, at most
  int unsigned     p_dispatch      = 700;  // a tile dispatched in a cycle (when allowed)
  int unsigned     p_ord           = 700;  // the order input offers its next entry
  int unsigned     p_src           = 700;  // a QR or replay output offers its next vector
  int unsigned     p_pop           = 300;  // a lane pops its input FIFO
  int unsigned     p_credit        = 700;  // a lane returns a pending credit
  int unsigned     p_rob           = 600;  // the reorder model releases the oldest completed vector
  int unsigned     proc_max        = 30;  // lane processing time, cycles, at most
  int unsigned     stall_pm        = 5;  // a stall phase starts (per input or output, per cycle)
  int unsigned     stall_max       = 60;  // longest stall phase, cycles
  int unsigned     p_err           = 40;  // a tile carries a read error
  int unsigned     p_abort_mid     = 0;  // abort a context after one of its vectors (not a last)
  int unsigned     p_abort_any     = 0;  // abort a busy context in any cycle
  int unsigned     abort_max       = 0;  // aborts in all
  int unsigned     p_mask_noise    = 20;  // flip the kill bit of a context that no job uses
  bit              src_always      = 0;  // every input offers whenever it has something
  bit              rate_check      = 0;  // one vector per cycle expected while everything flows
  // Coverage the test must reach
  bit              need_ready_low  = 0;  // every QR and replay ready seen low
  bit              need_rob_full   = 0;  // every reorder slot in use at some time
  bit              need_credit_out = 0;  // every lane without a credit at some time
  bit              need_mid_kill   = 0;  // a tile with killed and live vectors
  bit              need_reuse      = 0;  // an entry left open by an abort used by a later group
  bit              need_wrap       = 0;  // the sequence number wrapped
  int unsigned     need_lane_cases = 0;  // each case of the lane choice at least this often
  longint unsigned max_cycles      = 400000;
endclass
