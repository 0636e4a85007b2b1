// One engine lane to bs_sri: a read at a scaled-grid position of one store, answered
// with the interpolated sample after a fixed latency. ok is low when a row the
// interpolation needs was not live in the store.
interface bs_smp_if #(
    parameter int DATA_W = 2 * bs_pkg::HAARI_W
);
  import bs_pkg::*;

  logic                       req_valid;
  logic [STREAM_W-1:0]        req_stream;
  logic [SCALE_W-1:0]         req_scale;
  logic [FTAG_W-1:0]          req_frame;
  logic signed [SMP_COORD_W-1:0] req_u;
  logic signed [SMP_COORD_W-1:0] req_v;
  logic                       req_last;

  logic                       rsp_valid;
  logic                       rsp_ok;
  logic                       rsp_last;
  logic [DATA_W-1:0]          rsp_data;

  modport eng(
      output req_valid, req_stream, req_scale, req_frame, req_u, req_v, req_last,
      input rsp_valid, rsp_ok, rsp_last, rsp_data
  );
  modport sri(
      input req_valid, req_stream, req_scale, req_frame, req_u, req_v, req_last,
      output rsp_valid, rsp_ok, rsp_last, rsp_data
  );
endinterface
