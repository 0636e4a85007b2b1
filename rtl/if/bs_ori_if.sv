// Oriented point from bs_ori to bs_desc in the same engine. The orientation unit holds
// its result until the descriptor unit is ready. lost marks a point whose orientation
// reads found a row gone, which the descriptor unit aborts without reading.
interface bs_ori_if;
  import bs_pkg::*;

  logic                      valid;
  logic                      ready;
  bs_point_t                 point;
  logic [SLOT_W-1:0]         slot;
  logic                      upright;
  logic                      lost;
  logic [ANGLE_W-1:0]        angle;
  logic signed [TRIG_W-1:0]  cos_a;
  logic signed [TRIG_W-1:0]  sin_a;

  modport src(output valid, point, slot, upright, lost, angle, cos_a, sin_a, input ready);
  modport dst(input valid, point, slot, upright, lost, angle, cos_a, sin_a, output ready);
endinterface
