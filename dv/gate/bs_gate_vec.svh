// Vector comparison of a netlist with the RTL, included in a testbench module.
//
// The including module declares clk, rst_n, the unit's ports, and these:
//   `BS_GATE_BENCH    name of the testbench module, as a string
//   `BS_GATE_INPUTS   concatenation of every input but clk, rst_n first
//   `BS_GATE_OUTPUTS  concatenation of every output
//   STIM_W, RESULT_W  their widths
//   CYCLES            cycles to run, reset from X included
//   CONTROL, VALID    output bits that must be known after reset, and be 0 in reset
//   NUM_FIELDS, field_name(), field_width()  outputs by name, first one in the top bits
// and, with BS_GATE_RTL, the task drive(cycle) that sets the inputs of the next cycle
// and the function care(), the output bits that must match in this cycle.
//
// The RTL run writes one line per cycle: the outputs, the bits of them to compare, and
// the inputs it applies next. The netlist run reads the same lines, applies the same
// inputs and compares.

logic [  STIM_W-1:0] stim;
logic [RESULT_W-1:0] result;
logic [RESULT_W-1:0] expected;
logic [RESULT_W-1:0] care_mask;
logic                rst_n_applied;
int                  reset_cycles;
int                  vec_errors = 0;
int                  vec_cycle = 0;
int                  vec_file;
string               vec_path;

assign result = `BS_GATE_OUTPUTS;
`ifndef BS_GATE_RTL
assign `BS_GATE_INPUTS = stim;
`endif

always #1.1765 clk = !clk;

`ifdef BS_GATE_RTL
// Repeatable random numbers (xorshift64*), the same in every simulator
logic [63:0] random_state = 64'h9E37_79B9_7F4A_7C15;

function automatic logic [63:0] random64();
  random_state = random_state ^ (random_state >> 12);
  random_state = random_state ^ (random_state << 25);
  random_state = random_state ^ (random_state >> 27);
  return random_state * 64'h2545_F491_4F6C_DD1D;
endfunction

function automatic logic [4095:0] random_wide();
  logic [4095:0] value;
  for (int i = 0; i < 64; i++) value[i*64+:64] = random64();
  return value;
endfunction

// True with a probability of percent in 100
function automatic bit chance(input int percent);
  return int'(random64() % 100) < percent;
endfunction
`endif

function automatic string differing_fields(input logic [RESULT_W-1:0] seen,
                                           input logic [RESULT_W-1:0] wanted,
                                           input logic [RESULT_W-1:0] mask);
  string names;
  int    top;
  int    width;
  names = "";
  top = RESULT_W;
  for (int f = 0; f < NUM_FIELDS; f++) begin
    width = field_width(f);
    top = top - width;
    for (int b = top; b < top + width; b++) begin
      if (mask[b] && seen[b] !== wanted[b]) begin
        names = {names, " ", field_name(f)};
        break;
      end
    end
  end
  return names;
endfunction

// One field of a result, right-aligned, for the report
function automatic logic [1023:0] field_value(input logic [RESULT_W-1:0] value, input int field);
  logic [1023:0] part;
  int            top;
  top = RESULT_W;
  for (int f = 0; f <= field; f++) top = top - field_width(f);
  part = '0;
  for (int b = 0; b < field_width(field) && b < 1024; b++) part[b] = value[top+b];
  return part;
endfunction

task automatic vec_fail(input string what);
  $display("ERROR cycle %0d: %s", vec_cycle, what);
  vec_errors++;
endtask

// Per-field report of a mismatch, at most 20 of them
task automatic report_mismatch(input logic [RESULT_W-1:0] seen);
  int top;
  top = RESULT_W;
  for (int f = 0; f < NUM_FIELDS; f++) begin
    top = top - field_width(f);
    for (int b = top; b < top + field_width(f); b++) begin
      if (care_mask[b] && seen[b] !== expected[b]) begin
        if (vec_errors < 20) begin
          $display("ERROR cycle %0d: %s expected %0h, seen %0h", vec_cycle, field_name(f),
                   field_value(expected, f), field_value(seen, f));
        end
        vec_errors++;
        break;
      end
    end
  end
endtask

// Outputs that must hold in and after reset, checked on the RTL and on the netlist once
// the first reset has been applied for two cycles
task automatic check_reset_rules(input logic [RESULT_W-1:0] seen);
  if (reset_cycles < 2) return;
  if (rst_n_applied == 1'b0 && (seen & VALID) !== '0) begin
    vec_fail($sformatf("valid in reset:%s", differing_fields(seen & VALID, '0, VALID)));
  end
  if ((^(seen & CONTROL)) === 1'bx) begin
    vec_fail($sformatf("unknown control output:%s",
                       differing_fields(seen & CONTROL, '0, CONTROL)));
  end
endtask

initial begin
  int count;
  string line;
  clk = 1'b0;
  stim = '0;
  rst_n_applied = 1'b0;
  reset_cycles = 0;
  if (!$value$plusargs("vec=%s", vec_path)) begin
    $display("FAIL %s: no +vec=<file>", `BS_GATE_BENCH);
    $finish;
  end
`ifdef BS_GATE_RTL
  vec_file = $fopen(vec_path, "w");
`else
  vec_file = $fopen(vec_path, "r");
`endif
  if (vec_file == 0) begin
    $display("FAIL %s: cannot open %s", `BS_GATE_BENCH, vec_path);
    $finish;
  end
`ifdef BS_GATE_RTL
  if ($bits(`BS_GATE_INPUTS) != STIM_W || $bits(`BS_GATE_OUTPUTS) != RESULT_W) begin
    $display("FAIL %s: STIM_W or RESULT_W differs from the ports", `BS_GATE_BENCH);
    $finish;
  end
  `BS_GATE_INPUTS = '0;
`endif

  for (vec_cycle = 0; vec_cycle < CYCLES; vec_cycle++) begin
    @(negedge clk);
    check_reset_rules(result);
`ifdef BS_GATE_RTL
    care_mask = care();
    $fwrite(vec_file, "%h %h ", result, care_mask);
    drive(vec_cycle);
    $fwrite(vec_file, "%h\n", `BS_GATE_INPUTS);
    rst_n_applied = rst_n;
`else
    count = $fscanf(vec_file, "%h %h %h\n", expected, care_mask, stim);
    if (count != 3) begin
      vec_fail($sformatf("vector file %s ends early", vec_path));
      break;
    end
    if (((result ^ expected) & care_mask) !== '0) report_mismatch(result);
    rst_n_applied = stim[STIM_W-1];
`endif
    if (!rst_n_applied && reset_cycles < 2) reset_cycles++;
  end
  $fclose(vec_file);

  $display("%0d cycles compared", vec_cycle);
  if (vec_errors == 0) $display("PASS %s", `BS_GATE_BENCH);
  else $display("FAIL %s: %0d errors", `BS_GATE_BENCH, vec_errors);
  $finish;
end
