// Frame tokens into each store, the frame table it publishes, and the points the engines abort

module bs_tb_int_probe (
    input logic tok_valid,
    input bs_pkg::bs_tok_t tok
);
  int stream = -1;

  initial begin
    stream = bs_tb_pkg::probe_index($sformatf("%m"), "int_if");
    if (stream >= 0) bs_tb_pkg::bs_tb_store_log::attach("int_if", stream);
  end

  always @(posedge tb_top.clk) begin
    if (stream >= 0 && tb_top.sys_if.rst_n === 1'b1 && tok_valid === 1'b1)
      bs_tb_pkg::bs_tb_store_log::on_token(stream, tb_top.sys_if.cycle, tok);
  end
endmodule

module bs_tb_wm_probe (
    input logic [bs_pkg::NUM_SCALES-1:0][(1<<bs_pkg::FTAG_W)-1:0] fbase_valid,
    input logic [bs_pkg::NUM_SCALES-1:0][(1<<bs_pkg::FTAG_W)-1:0][bs_pkg::ROWSEQ_W-1:0] fbase,
    input logic [bs_pkg::NUM_SCALES-1:0][(1<<bs_pkg::FTAG_W)-1:0] closed,
    input logic [bs_pkg::NUM_SCALES-1:0][(1<<bs_pkg::FTAG_W)-1:0][bs_pkg::ROWSEQ_W-1:0] last_seq
);
  localparam int TAGS = 1 << bs_pkg::FTAG_W;

  int stream = -1;
  bit valid_before[bs_pkg::NUM_SCALES][TAGS];
  bit closed_before[bs_pkg::NUM_SCALES][TAGS];
  int fbase_before[bs_pkg::NUM_SCALES][TAGS];
  int last_before[bs_pkg::NUM_SCALES][TAGS];

  initial begin
    stream = bs_tb_pkg::probe_index($sformatf("%m"), "wm_if");
    if (stream >= 0) bs_tb_pkg::bs_tb_store_log::attach("wm_if", stream);
  end

  // A closure is a rise of closed or a new last_seq while closed stays set, and a frame
  // base is a rise of fbase_valid or a new value. The flags are automatic, because a
  // static declaration in a loop body would take its initial value only once.
  always @(posedge tb_top.clk) begin
    if (stream >= 0) begin
      for (int s = 0; s < bs_pkg::NUM_SCALES; s++) begin
        for (int f = 0; f < TAGS; f++) begin
          automatic bit is_valid = tb_top.sys_if.rst_n === 1'b1 && fbase_valid[s][f] === 1'b1;
          automatic bit is_closed = tb_top.sys_if.rst_n === 1'b1 && closed[s][f] === 1'b1;
          if (is_valid && (!valid_before[s][f] || int'(fbase[s][f]) != fbase_before[s][f]))
            bs_tb_pkg::bs_tb_store_log::on_fbase(stream, tb_top.sys_if.cycle, s, f,
                                                 int'(fbase[s][f]));
          if (is_closed && (!closed_before[s][f] || int'(last_seq[s][f]) != last_before[s][f]))
            bs_tb_pkg::bs_tb_store_log::on_close(stream, tb_top.sys_if.cycle, s, f,
                                                 int'(last_seq[s][f]));
          valid_before[s][f] = is_valid;
          closed_before[s][f] = is_closed;
          fbase_before[s][f] = int'(fbase[s][f]);
          last_before[s][f] = int'(last_seq[s][f]);
        end
      end
    end
  end
endmodule

module bs_tb_abort_probe (
    input logic valid,
    input bs_pkg::bs_point_t point,
    input logic [bs_pkg::SLOT_W-1:0] slot,
    input logic abort_valid,
    input logic [bs_pkg::SLOT_W-1:0] abort_slot
);
  int engine = -1;

  initial begin
    engine = bs_tb_pkg::probe_index($sformatf("%m"), "disp_if");
    if (engine >= 0) bs_tb_pkg::bs_tb_store_log::attach("disp_if", engine);
  end

  // An abort frees the slot before a dispatch of the same cycle can take it again
  always @(posedge tb_top.clk) begin
    if (engine >= 0 && tb_top.sys_if.rst_n === 1'b1) begin
      if (abort_valid === 1'b1)
        bs_tb_pkg::bs_tb_store_log::on_abort(engine, tb_top.sys_if.cycle, int'(abort_slot));
      if (valid === 1'b1)
        bs_tb_pkg::bs_tb_store_log::on_dispatch(engine, tb_top.sys_if.cycle, int'(slot), point);
    end
  end
endmodule

bind bs_int_if bs_tb_int_probe u_int_probe (
    .tok_valid(tok_valid),
    .tok(tok)
);

bind bs_wm_if bs_tb_wm_probe u_wm_probe (
    .fbase_valid(fbase_valid),
    .fbase(fbase),
    .closed(closed),
    .last_seq(last_seq)
);

bind bs_disp_if bs_tb_abort_probe u_abort_probe (
    .valid(valid),
    .point(point),
    .slot(slot),
    .abort_valid(abort_valid),
    .abort_slot(abort_slot)
);
