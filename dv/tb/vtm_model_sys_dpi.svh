// DPI-C imports of the job-level transaction model (dv/model/vtm_model_sys.h); the C header gives
// the meaning of every argument.
import "DPI-C" function void vtm_sys_init(
  input int axi_dw,
  input int k_max,
  input int mod_max,
  input int num_rings
);
import "DPI-C" function void vtm_sys_mem_write8(
  input longint addr,
  input int value
);
import "DPI-C" function void vtm_sys_mem_write32(
  input longint addr,
  input int value
);
import "DPI-C" function int vtm_sys_mem_read8(input longint addr);
import "DPI-C" function int vtm_sys_err_add(
  input longint base,
  input longint size,
  input int dir,
  input int resp
);
import "DPI-C" function void vtm_sys_err_clear();
import "DPI-C" function int vtm_sys_ring_setup(
  input int ring,
  input longint base,
  input int size
);
import "DPI-C" function void vtm_sys_ring_enable(
  input int ring,
  input int llr_inv
);
import "DPI-C" function int vtm_sys_ring_drain(input int ring);
import "DPI-C" function void vtm_sys_ring_prod(
  input int ring,
  input int prod,
  input int llr_inv
);
import "DPI-C" function void vtm_sys_reset();
import "DPI-C" function void vtm_sys_job_confirm(input int job);
import "DPI-C" function void vtm_sys_ring_get(
  input int ring,
  output int cons,
  output int prod,
  output int state,
  output int err_code,
  output longint err_addr,
  output int err_src,
  output int err_job,
  output int done_count
);
import "DPI-C" function void vtm_sys_ring_evt(
  input  int ring,
  output int job_done,
  output int job_err
);
import "DPI-C" function void vtm_sys_evt_clear();
import "DPI-C" function int vtm_sys_ring_counted(input int ring);
import "DPI-C" function int vtm_sys_ring_counted_job(
  input int ring,
  input int k
);
import "DPI-C" function int vtm_sys_job_num();
import "DPI-C" function void vtm_sys_job_get(
  input int job,
  output int ring,
  output int index,
  output longint desc_addr,
  output int status,
  output int counted,
  output int nt,
  output int nr,
  output int modu,
  output int k,
  output int g,
  output int count
);
import "DPI-C" function int vtm_sys_job_in_num(input int job);
import "DPI-C" function void vtm_sys_job_in_get(
  input int job,
  input int i,
  output longint addr,
  output int nbytes
);
import "DPI-C" function void vtm_sys_job_llr_area(
  input int job,
  output longint base,
  output int nbytes
);
import "DPI-C" function int vtm_sys_job_exp_num(input int job);
import "DPI-C" function void vtm_sys_job_exp_get(
  input int job,
  input int i,
  output longint addr,
  output int value,
  output int flag
);
import "DPI-C" function int vtm_sys_exp_num();
import "DPI-C" function void vtm_sys_exp_get(
  input int i,
  output longint addr,
  output int value,
  output int flag
);
import "DPI-C" function int vtm_sys_exp_take(
  input longint addr,
  output int value,
  output int flag
);
import "DPI-C" function int vtm_sys_model_errors();
import "DPI-C" function int vtm_sys_vec_llr(
  input  int job,
  input  int vec,
  output int llr[32]
);
import "DPI-C" function int vtm_sys_vec_detail(
  input int job,
  input int vec,
  output int r[32],
  output int z[8],
  output int surv[144],
  output int counts[2]
);
