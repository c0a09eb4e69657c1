// rddma_beat: one output that the unit owes: a tile beat, a descriptor beat or a read error
// pulse, with its expected fields, the burst and beat it comes from and the cycle of the R beat
// that caused it.
class rddma_beat;
  typedef enum {
    K_TILE,
    K_DESC,
    K_ERR
  } kind_e;
  kind_e kind;
  rddma_burst burst;
  int unsigned bidx;  // beat index in the burst
  longint unsigned t_r;
  // Tile beat
  int unsigned engine;
  vtm_tb_beat_t tb;
  // Descriptor beat
  vtm_desc_beat_t db;
  // Data (tile: compared on the valid lanes only; descriptor: whole beat)
  bit [AXI_DW_MAX-1:0] data;
  bit [AXI_DW_MAX-1:0] mask;
  // Error pulse
  vtm_rd_err_t e;

  function string sprint();
    case (kind)
      K_TILE:
      return $sformatf(
          "tile beat eng=%0d slot=%0d elem_lane0=%0d lanes=%b err=%b data=%h",
          engine,
          tb.slot,
          tb.elem_lane0,
          tb.lane_valid,
          tb.err,
          data & mask
      );
      K_DESC:
      return $sformatf(
          "desc beat ring=%0d beat=%0d last=%b err=%b data=%h",
          db.ring,
          db.beat,
          db.last,
          db.err,
          data
      );
      default: return $sformatf("error pulse ctx=%0d addr=0x%010h", e.ctx, e.addr);
    endcase
  endfunction
endclass
