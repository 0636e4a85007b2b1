// Transaction-level model of previous-frame matching
package bs_tlm_match_pkg;
  import bs_pkg::*;

`include "bs_tlm_match.svh"

endpackage
