// Store read port: the 2x2 neighbourhood with top-left grid point (row, col) of one ring,
// in frame-relative scaled coordinates, answered STORE_RD_LAT cycles later.
// The store applies the border rule and the row tag check; row_ok[i] is low when row
// row+i was needed and not live.
interface bs_srd_if #(
    parameter int DATA_W = 28
);
  import bs_pkg::*;

  logic                       req_valid;
  logic [FTAG_W-1:0]          req_frame;
  logic signed [SCOORD_W-FRAC_W-1:0] req_row;
  logic signed [SCOORD_W-FRAC_W-1:0] req_col;

  logic                       rsp_valid;
  logic [1:0]                 rsp_row_ok;
  logic [1:0][1:0][DATA_W-1:0] rsp_data;

  modport rd(output req_valid, req_frame, req_row, req_col, input rsp_valid, rsp_row_ok, rsp_data);
  modport store(input req_valid, req_frame, req_row, req_col, output rsp_valid, rsp_row_ok, rsp_data);
endinterface
