// Crossbar and interpolator constants
package bs_sri_pkg;
  import bs_pkg::*;

  // Interpolator stages: row products, row sum, column products, column sum
  localparam int INTERP_LAT = 4;

  // Lane request to response, in cycles
  localparam int SRI_LAT = STORE_RD_LAT + 3 + INTERP_LAT;

  // Integer part of a sample position
  localparam int ROWCOL_W = SMP_COORD_W - SMP_FRAC_W;

  // Bilinear weight, 1024 - f or f
  localparam int BLEND_W = SMP_FRAC_W + 1;

  // Fraction bits the Haar lane keeps, on top of the stored integer responses
  localparam int HAARI_FRAC_W = HAARI_W - HAAR_W;

endpackage
