// vtm_model_sys.h: job-level part of the transaction model of the Vantage-MIMO block.
// Written from the specification chapters "Descriptors and rings", "Registers" and "Memory
// formats". For the descriptors a testbench places in a ring and the memory image they point to,
// it predicts what the block leaves behind: the LLR bytes of every vector (vtm_model_qr per tile
// of a group of G vectors, G from 1 to 4096, tiled as the block tiles it; vtm_model_detect per
// vector), the status words written back, and per ring the consumer index, state, error code and
// address, completed-job count and interrupt events.
// It does not model time: every job of a running ring is evaluated when its doorbell is rung, so
// a testbench changes error windows, memory inputs and CTRL.LLR_INV only while the ring is idle.
// Memory reads and writes of the block are decided by error windows (SLVERR or DECERR by
// address), the same windows the testbench's AXI memory uses:
// - a read beat fails when any byte of the aligned beat lies in a read window;
// - a written byte fails when it lies in a write window (the beat then answers the error).
// All functions are DPI-C callable (int, long long, pointers for outputs).
#ifndef VTM_MODEL_SYS_H
#define VTM_MODEL_SYS_H

#ifdef __cplusplus
extern "C" {
#endif

enum {
  VTM_SYS_RINGS = 8,
  // How a ring's ERR_ADDR is predicted (vtm_sys_ring_get, err_src).
  VTM_SYS_ERRADDR_EXACT = 0,     // err_addr holds the value
  VTM_SYS_ERRADDR_RD_BURST = 1,  // ARADDR of a failing read burst of job err_job (bus view)
  VTM_SYS_ERRADDR_WR_BURST = 2,  // AWADDR of a failing write burst of job err_job (bus view)
  // Expected-memory entry flags (vtm_sys_exp_get, vtm_sys_job_exp_get).
  VTM_SYS_EXP_VALUE = 0,  // the byte must hold the value
  VTM_SYS_EXP_DC = 1,     // the block may write the byte or not, with any value
  // Three-valued expectation of an interrupt event.
  VTM_SYS_EVT_NO = 0,
  VTM_SYS_EVT_YES = 1,
  VTM_SYS_EVT_EITHER = 2
};

// Configuration of the block under test. Clears every ring, job, memory byte and window, and
// turns the column ordering off.
void vtm_sys_init(int axi_dw, int k_max, int mod_max, int num_rings);

// Column ordering of the next release (the QR chapter, section "Column ordering (next release)").
// supported 0 (after vtm_sys_init): the block as built; descriptor word 13 must be 0. 1: word 13
// bit 0 (COL_ORDER) is legal (bits 31:1 must be 0), and a job with it set is computed with one
// column permutation per H group (vtm_model_qr_ord); its LLRs are expected in the original layer
// order. Call it after vtm_sys_init, before the jobs it applies to are evaluated.
void vtm_sys_col_order_cfg(int supported);

// Memory image of the inputs (descriptors, H, y), byte by byte or one 32-bit word.
void vtm_sys_mem_write8(long long addr, int value);
void vtm_sys_mem_write32(long long addr, int value);
int vtm_sys_mem_read8(long long addr);

// Error windows: dir 0 read, 1 write; resp 2 SLVERR, 3 DECERR. Returns the window's index.
int vtm_sys_err_add(long long base, long long size, int dir, int resp);
void vtm_sys_err_clear(void);

// Register-level events, in the order software performs them.
// SIZE write (ring configurable): base and size, PROD = CONS = 0. Returns -1 if refused.
int vtm_sys_ring_setup(int ring, long long base, int size);
// CTRL write with ENABLE = 1 from IDLE, STOPPED or HALTED; llr_inv: CTRL.LLR_INV now.
void vtm_sys_ring_enable(int ring, int llr_inv);
// CTRL write with DRAIN = 1. The model knows the outcome only for a ring with no descriptor
// left (CONS == PROD): it goes from RUNNING to STOPPED. Returns -1 for a ring that still holds
// descriptors (the outcome depends on timing), else 0.
int vtm_sys_ring_drain(int ring);
// PROD write (doorbell); llr_inv: CTRL.LLR_INV now.
void vtm_sys_ring_prod(int ring, int prod, int llr_inv);
// Core reset: every job not confirmed complete becomes don't-care (LLRs and status word); every
// ring goes to IDLE with reset register values.
void vtm_sys_reset(void);
// The testbench saw a job complete (DONE_COUNT passed it): a later reset keeps its results.
void vtm_sys_job_confirm(int job);

// Ring prediction. state: vtm_ring_state_e; err_code: vtm_status_e; err_src: VTM_SYS_ERRADDR_*;
// err_job: the job that caused the halt (-1 if none).
void vtm_sys_ring_get(int ring, int* cons, int* prod, int* state, int* err_code,
                      long long* err_addr, int* err_src, int* err_job, int* done_count);
// Interrupt events since the last vtm_sys_evt_clear: VTM_SYS_EVT_* for JOB_DONE and JOB_ERR of
// the ring.
void vtm_sys_ring_evt(int ring, int* job_done, int* job_err);
void vtm_sys_evt_clear(void);
// Jobs counted by DONE_COUNT of the ring, in completion order (since the last set-up or reset).
int vtm_sys_ring_counted(int ring);
int vtm_sys_ring_counted_job(int ring, int k);

// Jobs: every descriptor the model evaluated (a descriptor evaluated again after a restart is a
// new job). status: vtm_status_e of the job (ST_PENDING while not reached).
int vtm_sys_job_num(void);
void vtm_sys_job_get(int job, int* ring, int* index, long long* desc_addr, int* status,
                     int* counted, int* nt, int* nr, int* modu, int* k, int* g, int* count);
// A job's input regions (H per group and y per fetch), for attributing bus bursts to jobs.
int vtm_sys_job_in_num(int job);
void vtm_sys_job_in_get(int job, int i, long long* addr, int* nbytes);
// The job's LLR area.
void vtm_sys_job_llr_area(int job, long long* base, int* nbytes);
// Expected bytes of one job (its LLRs and its status word), for the check at completion.
int vtm_sys_job_exp_num(int job);
void vtm_sys_job_exp_get(int job, int i, long long* addr, int* value, int* flag);
// Expected LLRs of one vector (nt*m bytes, memory order); returns the byte count.
int vtm_sys_vec_llr(int job, int vec, int* llr);
// What the lane receives and returns for one vector: r (VTM_NT_MAX*VTM_NT_MAX*2 ints, R of its
// group as vtm_model_qr gives it), z (VTM_NT_MAX*2), surv (VTM_SURV_WORDS, the final survivor
// list of vtm_model_detect) and counts {dp_used, relaxed_fills}. Returns 0, or -1 when the job
// or vector has no evaluation (a failed descriptor, a vector index out of range). With the column
// ordering, r and z are those of the ordered H and surv is in the ordered layer order.
int vtm_sys_vec_detail(int job, int vec, int* r, int* z, int* surv, int* counts);
// The column permutation of the vector's H group (VTM_NT_MAX ints: perm[p] = the column of H that
// is layer p of the detection; the identity for a job without COL_ORDER). Returns 0, or -1 as
// vtm_sys_vec_detail.
int vtm_sys_vec_perm(int job, int vec, int* perm);

// Every byte the block is expected to write, over all jobs (later jobs override earlier).
int vtm_sys_exp_num(void);
void vtm_sys_exp_get(int i, long long* addr, int* value, int* flag);

// The testbench overwrites addr (a new descriptor in a ring entry): the expectation for the byte
// ends. Returns 1 and the expectation if there was one, else 0.
int vtm_sys_exp_take(long long addr, int* value, int* flag);

// Calls of vtm_model_qr or vtm_model_detect that refused their inputs (a model defect).
int vtm_sys_model_errors(void);

#ifdef __cplusplus
}
#endif

#endif  // VTM_MODEL_SYS_H
