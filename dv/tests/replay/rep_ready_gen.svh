// rep_ready_gen: a ready pattern for the output port: high with probability permille per
// cycle, and, with probability burst_permille per cycle, a stall of 1 .. burst_max cycles
// (ready low). hold forces ready low until cleared.
class rep_ready_gen;
  int unsigned permille;
  int unsigned burst_permille;
  int unsigned burst_max;
  int unsigned burst_left;
  bit hold;

  function new();
    permille = 1000;
    burst_permille = 0;
    burst_max = 0;
    burst_left = 0;
    hold = 0;
  endfunction

  function void set(int unsigned p, int unsigned bp, int unsigned bmax);
    permille = p;
    burst_permille = bp;
    burst_max = bmax;
    burst_left = 0;
  endfunction

  function bit next();
    if (hold) return 1'b0;
    if (burst_left == 0 && burst_max != 0 && ($urandom % 1000) < burst_permille) begin
      burst_left = 1 + $urandom % burst_max;
    end
    if (burst_left != 0) begin
      burst_left--;
      return 1'b0;
    end
    return ($urandom % 1000) < permille;
  endfunction
endclass
