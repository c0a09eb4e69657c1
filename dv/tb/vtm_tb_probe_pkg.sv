// vtm_tb_probe_pkg: what the bound probe modules of the top-level testbench observe inside the
// design, for the classes (which make no hierarchical reference into the design). Each lane's
// output handshake (vtm_lane_probe) is logged with the lane's index and the vector's LLR
// address, from which a test finds the job and vector index.
package vtm_tb_probe_pkg;
  typedef struct {
    int unsigned lane;
    longint unsigned llr_addr;
    bit killed;
  } vtm_lane_obs_t;

  vtm_lane_obs_t lane_obs[$];

  // Lane index from the probe's instance path: the index of the enclosing gen_lane[i] block.
  function automatic int unsigned lane_of(string path);
    string key;
    int unsigned v;
    key = "gen_lane[";
    for (int i = 0; i + key.len() < path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        v = 0;
        for (int c = i + key.len(); c < path.len() && path[c] >= "0" && path[c] <= "9"; c++)
        v = v * 10 + int'(path[c] - "0");
        return v;
      end
    end
    return 0;
  endfunction

  function automatic void lane_out(string path, longint unsigned addr, bit killed);
    vtm_lane_obs_t o;
    o.lane = lane_of(path);
    o.llr_addr = addr;
    o.killed = killed;
    lane_obs.push_back(o);
  endfunction
endpackage
