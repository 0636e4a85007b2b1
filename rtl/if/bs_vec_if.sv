// Descriptor sums from bs_desc to bs_norm: 16 beats of four sums, beat 0 first.
// No backpressure.
interface bs_vec_if;
  import bs_pkg::*;

  logic                                valid;
  logic [3:0]                          beat;
  logic [3:0][DESC_SUM_W-1:0]          sums;
  bs_point_t                           point;
  logic [SLOT_W-1:0]                   slot;
  logic                                upright;
  logic [ANGLE_W-1:0]                  angle;

  modport src(output valid, beat, sums, point, slot, upright, angle);
  modport dst(input valid, beat, sums, point, slot, upright, angle);
endinterface
