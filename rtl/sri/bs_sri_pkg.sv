// Crossbar and interpolator constants
package bs_sri_pkg;
  import bs_pkg::*;

  // Lane request to response, in cycles
  localparam int SRI_LAT = STORE_RD_LAT + 5;

  // Integer part of a scaled-grid coordinate
  localparam int ROWCOL_W = SCOORD_W - FRAC_W;

  // Bilinear weight, 256 - f or f
  localparam int BLEND_W = FRAC_W + 1;

  // Fraction bits the Haar lane keeps, on top of the stored integer responses
  localparam int HAARI_FRAC_W = HAARI_W - HAAR_W;

endpackage
