// vtm_dp_spath.svh: the DP paths as the registers and queues of one DP level hold them, included
// inside the modules that need them (vtm_dp_pack, vtm_dp_stage), where ROW, the complex row of
// the level, is a parameter or a localparam declared before the include. No path of the level
// (or of the list completed to it) decides a layer below ROW, so only layers ROW .. NT_MAX-1 are
// held. spath_t: one path; spair_t: a DP pair (vtm_dp_pair_t) of them; path_cut: a vtm_path_t to
// spath_t; path_ext: back, the layers below ROW zero. No include guard: each including module
// needs its own copy of the definitions, at its own ROW.

typedef struct packed {
  logic [PED_W-1:0]         ped;
  vtm_csym_t [NT_MAX-1:ROW] sym;
} spath_t;

typedef struct packed {
  logic [VID_W-1:0] vid;
  logic [1:0]       valid;
  logic             last;
  spath_t [1:0]     path;
} spair_t;

function automatic spath_t path_cut(vtm_path_t p);
  spath_t o;
  o.ped = p.ped;
  for (int unsigned j = ROW; j < NT_MAX; j++) begin
    o.sym[j] = p.sym[j];
  end
  return o;
endfunction

function automatic vtm_path_t path_ext(spath_t p);
  vtm_path_t o;
  o     = '0;
  o.ped = p.ped;
  for (int unsigned j = ROW; j < NT_MAX; j++) begin
    o.sym[j] = p.sym[j];
  end
  return o;
endfunction
