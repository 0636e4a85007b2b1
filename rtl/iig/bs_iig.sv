module bs_iig
  import bs_pkg::*;
#(
    parameter int STREAM_ID = 0,
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                s_axis_tvalid,
    output logic                s_axis_tready,
    input  logic [   PIX_W-1:0] s_axis_tdata,
    input  logic                s_axis_tuser,
    input  logic                s_axis_tlast,
    input  bs_cfg_t [1:0]       cfg,
    input  logic                arm_pending,
    output logic                epoch_switch,
    output logic [ EPOCH_W-1:0] epoch,
    bs_int_if.src               int_o,
    bs_lb_if.iig                lb,
    output bs_iig_evt_t         evt
);
  assign s_axis_tready = rst_n;
  assign epoch_switch = 1'b0;
  assign epoch = '0;
  assign int_o.valid = 1'b0;
  assign int_o.x = '0;
  assign int_o.y = '0;
  assign int_o.value = '0;
  assign int_o.eol = 1'b0;
  assign int_o.tok_valid = 1'b0;
  assign int_o.tok = '0;
  assign lb.rd_data = '0;
  assign lb.row_valid = 1'b0;
  assign lb.rows_done = '0;
  assign lb.tok_valid = 1'b0;
  assign lb.tok = '0;
  assign evt = '0;
endmodule
