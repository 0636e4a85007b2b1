#!/usr/bin/env python3
"""Every ASAP7 cell that netlist_assigns.py rewrites, against the platform's models in Icarus."""
import os
import re
import shutil
import subprocess
import sys
import time

FLOW_HOME = os.environ.get("FLOW_HOME", "/opt/orfs/flow")
CELL_DIR = f"{FLOW_HOME}/platforms/asap7/verilog/stdcell"
COMBINATIONAL = [f"{CELL_DIR}/asap7sc7p5t_{group}_RVT_TT_201020.v" for group in ("AO", "INVBUF", "OA", "SIMPLE")]
SEQUENTIAL = f"{CELL_DIR}/asap7sc7p5t_SEQ_RVT_TT_220101.v"
FLOP_MODELS = [f"{CELL_DIR}/dff.v", "syn/models/asap7_dff_verilator.v"]
EMPTY = f"{CELL_DIR}/empty.v"
OUT = "build/gate-cells"
FLOP_STEPS = 1000
FLOP_SEED = 11


def fail(message):
    print(f"FAILED gate-cells: {message}")
    sys.exit(1)


# Name, inputs and outputs of each module, from its port declarations
def read_ports(path):
    with open(path) as source:
        text = source.read()
    text = re.sub(r"//[^\n]*", "", text)
    text = re.sub(r"primitive\b.*?endprimitive", "", text, flags=re.S)
    cells = {}
    for match in re.finditer(r"\bmodule\s+(\w+)\s*(\(.*?\))?\s*;(.*?)\bendmodule", text, re.S):
        name, header, body = match.groups()
        ports = {"input": [], "output": []}
        for direction, names in re.findall(r"\b(input|output)\b(?:\s+reg\b)?([^;]*);", body):
            ports[direction] += [port.strip() for port in names.split(",")]

        # ANSI header, one declaration a port
        for direction, port in re.findall(r"\b(input|output)\b(?:\s+(?:reg|wire)\b)?\s*(\w+)", header or ""):
            ports[direction].append(port)
        cells[name] = ports
    return cells


def instance(cell, name, pins):
    lines = [f"  {cell} {name} ("]
    lines += [f"    .{pin}({net})," for pin, net in pins]
    lines[-1] = lines[-1].rstrip(",")
    return lines + ["  );"]


def write_netlist(path, combinational, flops, empty):
    width = max(len(ports["input"]) for ports in combinational.values())
    outputs = sum(len(ports["output"]) for ports in combinational.values())
    lines = ["`timescale 1ns/10ps",
             "module cells_netlist (",
             f"    input [{width - 1}:0] stimulus,",
             "    input clock,",
             f"    input [{len(flops) - 1}:0] data,",
             f"    output [{outputs - 1}:0] result,",
             f"    output [{len(flops) - 1}:0] state",
             ");"]

    # One instance per cell, inputs from the shared stimulus
    bit = 0
    for index, (cell, ports) in enumerate(sorted(combinational.items())):
        pins = [(port, f"stimulus[{number}]") for number, port in enumerate(ports["input"])]
        for port in ports["output"]:
            pins.append((port, f"result[{bit}]"))
            bit += 1
        lines += instance(cell, f"_{index}_", pins)

    # Escaped flop names as synthesis writes them
    for index, (cell, ports) in enumerate(sorted(flops.items())):
        pins = [("CLK", "clock"), ("D", f"data[{index}]"), (ports["output"][0], f"state[{index}]")]
        lines += instance(cell, f"\\flop.{cell}[{index}]$_DFF_P_ ", pins)

    for index, cell in enumerate(sorted(empty)):
        lines.append(f"  {cell} TAP_{index} ();")
    lines.append("endmodule")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")
    return width


# Side by side, every stimulus value, then a random flop sequence
def write_testbench(path, combinational, flops, width):
    outputs = sum(len(ports["output"]) for ports in combinational.values())
    lines = ["`timescale 1ns/10ps",
             "module tb_cells;",
             f"  reg [{width - 1}:0] stimulus;",
             "  reg clock;",
             f"  reg [{len(flops) - 1}:0] data;",
             f"  wire [{outputs - 1}:0] model_result, rewritten_result;",
             f"  wire [{len(flops) - 1}:0] model_state, rewritten_state;",
             f"  reg [{outputs - 1}:0] result_failed;",
             f"  reg [{len(flops) - 1}:0] state_failed;",
             "  integer seed;",
             "  integer step;",
             "  integer edges;",
             "",
             "  cells_netlist model (.stimulus(stimulus), .clock(clock), .data(data),",
             "      .result(model_result), .state(model_state));",
             "  cells_rewritten rewritten (.stimulus(stimulus), .clock(clock), .data(data),",
             "      .result(rewritten_result), .state(rewritten_state));",
             "",
             "  task check_results;",
             "    begin"]
    bit = 0
    for cell, ports in sorted(combinational.items()):
        shown = " ".join(f"{port}=%b" for port in ports["input"])
        values = ", ".join(f"stimulus[{number}]" for number in range(len(ports["input"])))
        for port in ports["output"]:
            lines += [f"      if (!result_failed[{bit}] && (model_result[{bit}] !== rewritten_result[{bit}]"
                      f" || $isunknown(model_result[{bit}]) || $isunknown(rewritten_result[{bit}]))) begin",
                      f"        $display(\"FAIL {cell} {port}: rewritten %b, model %b at {shown}\",",
                      f"                 rewritten_result[{bit}], model_result[{bit}], {values});",
                      f"        result_failed[{bit}] = 1;",
                      "      end"]
            bit += 1
    lines += ["    end", "  endtask", "", "  task check_states;", "    begin"]
    for index, (cell, ports) in enumerate(sorted(flops.items())):
        lines += [f"      if (!state_failed[{index}] && (model_state[{index}] !== rewritten_state[{index}]"
                  f" || $isunknown(model_state[{index}]) || $isunknown(rewritten_state[{index}]))) begin",
                  f"        $display(\"FAIL {cell} {ports['output'][0]}: rewritten %b, model %b after step %0d\",",
                  f"                 rewritten_state[{index}], model_state[{index}], step);",
                  f"        state_failed[{index}] = 1;",
                  "      end"]
    lines += ["    end",
              "  endtask",
              "",
              "  initial begin",
              "    result_failed = 0;",
              "    state_failed = 0;",
              "    clock = 0;",
              "    data = 0;",
              "    stimulus = 0;",
              f"    repeat ({2 ** width}) begin",
              "      #1 check_results;",
              "      stimulus = stimulus + 1;",
              "    end",
              "",
              "    // Every flop starts at X, so states count from the first rising edge",
              f"    seed = {FLOP_SEED};",
              "    edges = 0;",
              f"    for (step = 0; step < {FLOP_STEPS}; step = step + 1) begin",
              "      #1;",
              "      case ($unsigned($random(seed)) % 3)",
              "        0: data = $random(seed);",
              "        1: if (!clock) begin",
              "          clock = 1;",
              "          edges = edges + 1;",
              "        end",
              "        default: clock = 0;",
              "      endcase",
              "      #1 if (edges > 0) check_states;",
              "    end",
              "    $display(\"DONE %0d stimuli, %0d rising edges\", 2 ** $bits(stimulus), edges);",
              "    $finish;",
              "  end",
              "endmodule"]
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def refused_cells(path, cells, ports, models):
    lines = ["module others_netlist (input [15:0] wires);"]
    for index, cell in enumerate(cells):
        pins = [(port, f"wires[{number}]") for number, port in enumerate(ports[cell]["input"] + ports[cell]["output"])]
        lines += instance(cell, f"_{index}_", pins)
    with open(path, "w") as out:
        out.write("\n".join(lines + ["endmodule"]) + "\n")
    result = subprocess.run([sys.executable, "dv/gate/netlist_assigns.py", path] + models,
                            stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
    missing = re.search(r"no model of (.*)", result.stderr)
    return set(missing.group(1).split()) if result.returncode != 0 and missing else set()


def run(command, log):
    with open(log, "a") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode


def main():
    start = time.time()
    for tool in ("iverilog", "vvp"):
        if not shutil.which(tool):
            fail(f"{tool} not on PATH")
    for path in COMBINATIONAL + [SEQUENTIAL, EMPTY] + FLOP_MODELS:
        if not os.path.isfile(path):
            fail(f"no cell model file {path}")
    os.makedirs(OUT, exist_ok=True)
    log = f"{OUT}/gate_cells.log"
    open(log, "w").close()

    # Cells of the models that the rewriting is given
    combinational = {}
    for path in COMBINATIONAL:
        combinational.update(read_ports(path))
    flops = {}
    for path in FLOP_MODELS:
        flops.update(read_ports(path))
    empty = set(read_ports(EMPTY))
    sequential = read_ports(SEQUENTIAL)
    problems = [f"{cell} has no output" for cell, ports in combinational.items() if not ports["output"]]
    problems += [f"{cell} has no model in the platform's sequential cells" for cell in flops if cell not in sequential]
    problems += [f"{cell} is not a flop with D, CLK and one output" for cell, ports in flops.items()
                 if sorted(ports["input"]) != ["CLK", "D"] or len(ports["output"]) != 1]
    if problems:
        for problem in problems:
            print(f"FAIL   {problem}")
        fail(f"{len(problems)} cells cannot be checked")

    netlist = f"{OUT}/cells_netlist.v"
    rewritten = f"{OUT}/cells_rewritten.v"
    testbench = f"{OUT}/tb_cells.sv"
    width = write_netlist(netlist, combinational, flops, empty)
    write_testbench(testbench, combinational, flops, width)

    # Rewriting, as make gate-top calls it
    models = COMBINATIONAL + FLOP_MODELS + [EMPTY]
    with open(rewritten, "w") as out:
        result = subprocess.run([sys.executable, "dv/gate/netlist_assigns.py", netlist] + models,
                                stdout=out, stderr=subprocess.PIPE, text=True)
    if result.returncode != 0:
        missing = re.search(r"no model of (.*)", result.stderr)
        if missing:
            for cell in missing.group(1).split():
                print(f"FAIL   {cell}: not rewritten")
        else:
            print(result.stderr.strip())
        fail(f"netlist_assigns.py exited with {result.returncode}")
    with open(rewritten) as source:
        text = source.read()
    text, renamed = re.subn(r"^module cells_netlist\b", "module cells_rewritten", text, flags=re.M)
    if renamed != 1:
        fail(f"no module cells_netlist in {rewritten}")
    with open(rewritten, "w") as out:
        out.write(text)

    # The platform's other sequential cells must stop the rewriting, because it has no model of them
    others = sorted(set(sequential) - set(flops))
    refused = refused_cells(f"{OUT}/others_netlist.v", others, sequential, models)
    accepted = [cell for cell in others if cell not in refused]
    for cell in accepted:
        print(f"FAIL   {cell}: rewritten without a model")

    # Both forms in one Icarus run, the cells as make gate reads them
    reference = sorted(COMBINATIONAL + [SEQUENTIAL]) + [EMPTY]
    vvp_file = f"{OUT}/tb_cells.vvp"
    if run(["iverilog", "-g2012", "-o", vvp_file, "-s", "tb_cells"] + reference + [netlist, rewritten, testbench], log):
        fail(f"iverilog, see {log}")
    if run(["vvp", "-n", vvp_file], log):
        fail(f"vvp, see {log}")

    with open(log) as source:
        report = source.read()
    failures = re.findall(r"^FAIL .*$", report, re.M)
    done = re.search(r"^DONE (\d+) stimuli, (\d+) rising edges$", report, re.M)
    for line in failures:
        print("FAIL   " + line[5:])
    if not done:
        fail(f"the testbench did not finish, see {log}")
    failures += accepted
    outputs = sum(len(ports["output"]) for ports in combinational.values())
    combinations = sum(2 ** len(ports["input"]) for ports in combinational.values())
    summary = (f"{len(combinational)} combinational cells with {outputs} outputs, {combinations} input combinations"
               f" (stimulus of {width} bits, {done.group(1)} values), {len(flops)} flops over"
               f" {done.group(2)} rising edges, {len(empty)} empty cells,"
               f" {len(others) - len(accepted)} of {len(others)} other sequential cells refused,"
               f" {time.time() - start:.0f} s")
    if failures:
        fail(f"{len(failures)} failures; {summary}")
    print(f"PASS   gate-cells: {summary}")


if __name__ == "__main__":
    main()
