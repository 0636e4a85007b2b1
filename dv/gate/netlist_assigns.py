#!/usr/bin/env python3
"""Rewrite an ASAP7 netlist for Verilator with one statement per standard cell.

Usage: netlist_assigns.py <netlist> <cell model file>... > <output>
"""
import re
import sys

CELL_SUFFIX = "_ASAP7_75t_R"
OPERATORS = {"and": "&", "or": "|", "xor": "^"}


def read_models(paths):
    functions = {}
    flops = {}
    empty = set()
    for path in paths:
        with open(path) as source:
            text = re.sub(r"specify.*?endspecify", "", source.read(), flags=re.S)
        for match in re.finditer(r"module\s+(\w+)\s*(?:\((.*?)\))?\s*;(.*?)endmodule", text, re.S):
            name, ports, body = match.groups()
            if not (ports or "").strip():
                empty.add(name)
                continue
            flop = re.search(r"always\s*@\(posedge\s+(\w+)\)\s*(?:begin)?\s*(\w+)\s*<=\s*(~?)\s*(\w+)\s*;", body)
            if flop:
                flops[name] = flop.groups()
                continue
            function = cell_function(body)
            if function:
                functions[name] = function
    return functions, flops, empty


# Output expressions of a cell built only from gate primitives, else None
def cell_function(body):
    outputs = [port.strip() for group in re.findall(r"output\s+([^;]*);", body) for port in group.split(",")]
    inputs = [port.strip() for group in re.findall(r"input\s+([^;]*);", body) for port in group.split(",")]
    drivers = {}
    for line in body.splitlines():
        line = line.strip()
        if not line or line.startswith("//") or re.match(r"(output|input|wire)\b", line):
            continue
        gate = re.match(r"(not|buf|and|or|xor|nand|nor|xnor)\s*\((.*)\)\s*;$", line)
        if not gate:
            return None
        terminals = [terminal.strip() for terminal in gate.group(2).split(",")]
        drivers[terminals[0]] = (gate.group(1), terminals[1:])

    def expression(signal):
        if signal not in drivers:
            return signal
        kind, operands = drivers[signal]
        terms = [expression(operand) for operand in operands]
        if kind == "buf":
            return terms[0]
        if kind == "not":
            return "~" + terms[0]
        inverted = kind in ("nand", "nor", "xnor")
        joined = "(" + f" {OPERATORS[kind[1:] if inverted else kind]} ".join(terms) + ")"
        return "~" + joined if inverted else joined

    return {"inputs": set(inputs), "outputs": {port: expression(port) for port in outputs}}


def rewrite(netlist, functions, flops, empty, out):
    unknown = set()
    instance = None
    pins = {}
    identifier = re.compile(r"\b[A-Za-z_]\w*\b")
    with open(netlist) as source:
        for line in source:
            if instance is None:
                start = re.match(r"\s*(\w+)\s+(\\\S+ |\S+)\s*\((.*)$", line)
                if not start or not start.group(1).endswith(CELL_SUFFIX):
                    out.write(line)
                    continue
                cell, name, rest = start.groups()
                if cell not in functions and cell not in flops and cell not in empty:
                    unknown.add(cell)
                    out.write(line)
                    continue
                instance = (cell, name.strip())
                pins = {}
                line = rest
            for pin, net in re.findall(r"\.(\w+)\s*\(([^()]*)\)", line):
                pins[pin] = net
            if ")" not in line or not re.search(r"\)\s*;\s*$", line):
                continue

            # Whole instance read
            cell, name = instance
            instance = None
            if cell in functions:
                function = functions[cell]
                for port, expression in function["outputs"].items():
                    if not pins.get(port, "").strip():
                        continue
                    value = identifier.sub(
                        lambda m: f"({pins[m.group(0)]})" if m.group(0) in function["inputs"] else m.group(0),
                        expression)
                    out.write(f"  assign {pins[port]} = {value};\n")
            elif cell in flops:
                clock, output, invert, data = flops[cell]
                if not pins.get(output, "").strip():
                    continue
                state = "\\q$" + name.lstrip("\\") + " "
                out.write(f"  reg {state};\n")
                out.write(f"  always @(posedge {pins[clock]}) {state} <= {invert}({pins[data]});\n")
                out.write(f"  assign {pins[output]} = {state};\n")
    return unknown


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: netlist_assigns.py <netlist> <cell model file>...")
    functions, flops, empty = read_models(sys.argv[2:])
    unknown = rewrite(sys.argv[1], functions, flops, empty, sys.stdout)
    if unknown:
        sys.exit("netlist_assigns.py: no model of " + " ".join(sorted(unknown)))


if __name__ == "__main__":
    main()
