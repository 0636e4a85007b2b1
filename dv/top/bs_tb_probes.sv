// Admission traffic inside bs_top, seen on the interfaces between the units

// Candidates and tokens into a stream's bs_adm. The whole replay of the stream runs at the
// falling edge, after every probe has sampled the rising edge.
module bs_tb_cand_probe (
    input logic valid,
    input bs_pkg::bs_cand_t cand,
    input logic tok_valid,
    input bs_pkg::bs_tok_t tok
);
  int stream = -1;
  longint unsigned cycle;

  initial begin
    stream = bs_tb_pkg::probe_index($sformatf("%m"), "cand_if");
    bs_tb_pkg::probe_found($sformatf("%m"), stream);
  end

  always @(posedge tb_top.clk) begin
    cycle = tb_top.sys_if.cycle;
    if (stream >= 0 && bs_tb_pkg::admission != null && tb_top.sys_if.rst_n === 1'b1) begin
      if (valid === 1'b1) bs_tb_pkg::admission.on_cand(stream, cycle, cand);
      if (tok_valid === 1'b1) bs_tb_pkg::admission.on_token(stream, cycle, tok);
    end
  end

  always @(negedge tb_top.clk) begin
    if (stream >= 0 && bs_tb_pkg::admission != null) begin
      if (tb_top.sys_if.rst_n === 1'b1) bs_tb_pkg::admission.step(stream, cycle);
      else bs_tb_pkg::admission.reset_stream(stream);
    end
  end
endmodule

// Queue heads, pops and ledger pulses of a stream's bs_adm
module bs_tb_queue_probe (
    input logic [bs_pkg::NUM_SCALES-1:0] head_valid,
    input bs_pkg::bs_point_t head[bs_pkg::NUM_SCALES],
    input logic [bs_pkg::NUM_SCALES-1:0] pop,
    input logic admit,
    input logic [bs_pkg::FTAG_W-1:0] admit_frame,
    input logic sof,
    input logic eof,
    input logic [bs_pkg::FTAG_W-1:0] eof_frame
);
  int stream = -1;

  initial begin
    stream = bs_tb_pkg::probe_index($sformatf("%m"), "q_if");
    bs_tb_pkg::probe_found($sformatf("%m"), stream);
  end

  always @(posedge tb_top.clk) begin
    if (stream >= 0 && bs_tb_pkg::admission != null && tb_top.sys_if.rst_n === 1'b1) begin
      for (int s = 0; s < bs_pkg::NUM_SCALES; s++) begin
        if (pop[s] === 1'b1 && head_valid[s] === 1'b1)
          bs_tb_pkg::admission.on_pop(stream, tb_top.sys_if.cycle, s, head[s]);
      end
      if (admit === 1'b1) bs_tb_pkg::admission.on_admit(stream, tb_top.sys_if.cycle, admit_frame);
      if (sof === 1'b1) bs_tb_pkg::admission.on_sof(stream, tb_top.sys_if.cycle);
      if (eof === 1'b1) bs_tb_pkg::admission.on_eof(stream, tb_top.sys_if.cycle, eof_frame);
    end
  end
endmodule

// Dispatches to an engine and the points it aborts
module bs_tb_disp_probe (
    input logic valid,
    input bs_pkg::bs_point_t point,
    input logic [bs_pkg::SLOT_W-1:0] slot,
    input logic abort_valid,
    input logic [bs_pkg::SLOT_W-1:0] abort_slot
);
  int engine = -1;

  initial begin
    engine = bs_tb_pkg::probe_index($sformatf("%m"), "disp_if");
    bs_tb_pkg::probe_found($sformatf("%m"), engine);
  end

  always @(posedge tb_top.clk) begin
    if (engine >= 0 && bs_tb_pkg::admission != null && tb_top.sys_if.rst_n === 1'b1) begin
      if (valid === 1'b1)
        bs_tb_pkg::admission.on_dispatch(engine, tb_top.sys_if.cycle, int'(slot), point);
      if (abort_valid === 1'b1)
        bs_tb_pkg::admission.on_release(engine, tb_top.sys_if.cycle, int'(abort_slot));
    end
  end
endmodule

// Record slots released by bs_wr
module bs_tb_credit_probe (
    input logic [bs_pkg::MAX_ENGINES-1:0] release_valid,
    input logic [bs_pkg::MAX_ENGINES-1:0][bs_pkg::SLOT_W-1:0] release_slot
);
  bit top_level;
  string path;

  // Any instance right under bs_top. The path is taken outside a block, which %m would name.
  initial begin
    path = $sformatf("%m");
    top_level = path.len() > 13 && path.substr(0, 12) == "tb_top.u_dut.";
    for (int i = 13; i < path.len() - 15; i++) if (path[i] == ".") top_level = 1'b0;
    bs_tb_pkg::probe_found(path, top_level ? 0 : -1);
  end

  always @(posedge tb_top.clk) begin
    if (top_level && bs_tb_pkg::admission != null && tb_top.sys_if.rst_n === 1'b1) begin
      for (int e = 0; e < bs_pkg::MAX_ENGINES; e++) begin
        if (release_valid[e] === 1'b1) begin
          bs_tb_pkg::admission.on_release(e, tb_top.sys_if.cycle, int'(release_slot[e]));
          if (bs_tb_pkg::tap_watch != null)
            bs_tb_pkg::tap_watch.on_release(e, int'(release_slot[e]));
        end
      end
    end
  end
endmodule

bind bs_cand_if bs_tb_cand_probe u_cand_probe (
    .valid(valid),
    .cand(cand),
    .tok_valid(tok_valid),
    .tok(tok)
);

bind bs_q_if bs_tb_queue_probe u_queue_probe (
    .head_valid(head_valid),
    .head(head),
    .pop(pop),
    .admit(admit),
    .admit_frame(admit_frame),
    .sof(sof),
    .eof(eof),
    .eof_frame(eof_frame)
);

bind bs_disp_if bs_tb_disp_probe u_disp_probe (
    .valid(valid),
    .point(point),
    .slot(slot),
    .abort_valid(abort_valid),
    .abort_slot(abort_slot)
);

bind bs_credit_if bs_tb_credit_probe u_credit_probe (
    .release_valid(release_valid),
    .release_slot(release_slot)
);
