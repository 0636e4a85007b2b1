module bs_adm
  import bs_pkg::*;
#(
    parameter int STREAM_ID = 0,
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800,
    parameter bit OCTAVE2_EN = 1'b1,
    parameter int QUEUE_DEPTH = 16
) (
    input  logic              clk,
    input  logic              rst_n,
    input  bs_cfg_t [1:0]     cfg,
    bs_cand_if.dst            cand,
    bs_th_if.src              th,
    bs_wm_if.mon              wm,
    bs_q_if.src               q,
    output bs_adm_evt_t       evt,
    output logic [RESP_W-1:0] threshold
);
  assign th.threshold = '0;
  assign th.frame = '0;
  assign q.head_valid = '0;
  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_head
    assign q.head[s] = '0;
  end
  assign q.admit = 1'b0;
  assign q.admit_frame = '0;
  assign q.admit_epoch = '0;
  assign q.eof = 1'b0;
  assign q.eof_frame = '0;
  assign q.sof = 1'b0;
  assign q.sof_frame = '0;
  assign q.sof_epoch = '0;
  assign evt = '0;
  assign threshold = '0;
endmodule
