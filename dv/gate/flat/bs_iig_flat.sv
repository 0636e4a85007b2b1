// bs_iig with its interface ports flattened under the names the netlist gives them
module bs_iig_flat
  import bs_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   s_axis_tvalid,
    output logic                                   s_axis_tready,
    input  logic        [               PIX_W-1:0] s_axis_tdata,
    input  logic                                   s_axis_tuser,
    input  logic                                   s_axis_tlast,
    input  bs_cfg_t     [                     1:0] cfg,
    input  logic                                   arm_pending,
    output logic                                   epoch_switch,
    output logic        [             EPOCH_W-1:0] epoch,
    output logic                                   \int_o.valid ,
    output logic        [               POS_W-1:0] \int_o.x ,
    output logic        [               POS_W-1:0] \int_o.y ,
    output logic        [               SII_W-1:0] \int_o.value ,
    output logic                                   \int_o.eol ,
    output logic                                   \int_o.tok_valid ,
    output bs_tok_t                                \int_o.tok ,
    input  logic                                   \lb.rd_en ,
    input  logic        [               POS_W-2:0] \lb.rd_word ,
    output logic        [           57*2*LB_W-1:0] \lb.rd_data ,
    output logic        [            ROWSEQ_W-1:0] \lb.line_seq ,
    output logic        [            ROWSEQ_W-1:0] \lb.done_seq ,
    output logic        [       LINE_PERIOD_W-1:0] \lb.period ,
    output logic                                   \lb.tok_valid ,
    output bs_tok_t                                \lb.tok ,
    output logic        [            ROWSEQ_W-1:0] \lb.tok_seq ,
    output logic        [                     5:0] \lb.tok_slot ,
    output logic        [               POS_W-1:0] \lb.tok_width ,
    output logic        [               POS_W-1:0] \lb.tok_height ,
    input  logic                                   \lb.tok_pop ,
    output bs_iig_evt_t                            evt
);

  bs_int_if int_o ();
  bs_lb_if lb ();

  assign \int_o.valid = int_o.valid;
  assign \int_o.x = int_o.x;
  assign \int_o.y = int_o.y;
  assign \int_o.value = int_o.value;
  assign \int_o.eol = int_o.eol;
  assign \int_o.tok_valid = int_o.tok_valid;
  assign \int_o.tok = int_o.tok;
  assign lb.rd_en = \lb.rd_en ;
  assign lb.rd_word = \lb.rd_word ;
  assign \lb.rd_data = lb.rd_data;
  assign \lb.line_seq = lb.line_seq;
  assign \lb.done_seq = lb.done_seq;
  assign \lb.period = lb.period;
  assign \lb.tok_valid = lb.tok_valid;
  assign \lb.tok = lb.tok;
  assign \lb.tok_seq = lb.tok_seq;
  assign \lb.tok_slot = lb.tok_slot;
  assign \lb.tok_width = lb.tok_width;
  assign \lb.tok_height = lb.tok_height;
  assign lb.tok_pop = \lb.tok_pop ;

  bs_iig #(
      .MAX_WIDTH(320)
  ) u_iig (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .cfg          (cfg),
      .arm_pending  (arm_pending),
      .epoch_switch (epoch_switch),
      .epoch        (epoch),
      .int_o        (int_o),
      .lb           (lb),
      .evt          (evt)
  );

endmodule
