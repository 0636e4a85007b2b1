#!/usr/bin/env bash
# Synthesized bs_top of the layout build: top-level tests in Verilator, then its reset
# from X in Icarus. Usage: dv/gate/gate_top.sh [verilator|icarus|both]
set -uo pipefail
mode=${1:-both}
run=${GATE_TOP_RUN:-bs_top_gate}
pnr_dir=${GATE_PNR_DIR:-build/pnr}
flow=${FLOW_HOME:-/opt/orfs/flow}
verilator=${VERILATOR:-verilator}
# Plusargs of each test, one test per line
tests=${GATE_TOP_TESTS:-"+test=top_streams +seed=8 +tlm
+test=top_match_streams +seed=65 +tlm"}
memory_kb=${GATE_TOP_MEM_KB:-8000000}
cell_form=${GATE_TOP_CELLS:-assign}
out=build/gate-top
cells=$flow/platforms/asap7/verilog/stdcell
net=$pnr_dir/$run/results/asap7/$run/base/1_2_yosys.v

if [ ! -s "$net" ]; then
  echo "FAILED gate-top: no netlist $net"
  exit 1
fi
mkdir -p $out
echo "gate-top: $net"

# Resources of a step from the report of /usr/bin/time -v
resources() {
  awk -F': ' '/Elapsed \(wall clock\)/ { wall = $2 } /Maximum resident/ { peak = $2 }
    /User time/ { user = $2 } /System time/ { sys = $2 }
    END { printf "%s wall, %.0f processor s, peak %.2f GB\n", wall, user + sys, peak / 1000000 }' "$1"
}

# Verilator cannot read the sequential cells' UDP tables, so the flops come from the
# platform's dff.v and syn/models, and the other cells from the combinational models.
# Verilator takes about 17 KB per cell instance of these models, so by default the
# netlist is rewritten first with one assignment or always block per cell
# (GATE_TOP_CELLS=models keeps the instances).
run_verilator() {
  local mdir=$out/verilator
  local log=$out/verilator.log
  local cell_models="$cells/asap7sc7p5t_AO_RVT_TT_201020.v $cells/asap7sc7p5t_INVBUF_RVT_TT_201020.v
    $cells/asap7sc7p5t_OA_RVT_TT_201020.v $cells/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
    $cells/dff.v $cells/empty.v syn/models/asap7_dff_verilator.v"
  local sources
  cell_models=$(echo $cell_models)
  rm -rf $mdir
  : > $log

  case $cell_form in
    assign)
      sources=$out/netlist_assigns.v
      /usr/bin/time -v -o $out/assigns.time python3 dv/gate/netlist_assigns.py $net $cell_models \
        > $sources 2>> $log || {
        echo "FAILED gate-top verilator: rewriting the netlist, see $log"
        return 1
      }
      echo "gate-top assigns: $(resources $out/assigns.time)"
      ;;
    models) sources="$cell_models $net" ;;
    *)
      echo "FAILED gate-top verilator: GATE_TOP_CELLS is assign or models, not $cell_form"
      return 1
      ;;
  esac

  /usr/bin/time -v -o $out/verilate.time bash -c "ulimit -v $memory_kb; exec $verilator \
    --main --exe --timing --assert -Wno-fatal -Werror-USERERROR -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
    --x-assign unique --x-initial unique --output-split 5000 --output-split-cfuncs 5000 \
    --Mdir $mdir --top-module tb_top -j 2 -o sim -f dv/top/tb_netlist.f $sources" >> $log 2>&1 || {
    echo "FAILED gate-top verilator: verilating, see $log"
    echo "gate-top verilate: $(resources $out/verilate.time)"
    return 1
  }
  /usr/bin/time -v -o $out/compile.time bash -c "ulimit -v $memory_kb; exec make -C $mdir \
    -f Vtb_top.mk -j 2 OPT_FAST=-O1 OPT_GLOBAL=-O2 OPT_SLOW=" >> $log 2>&1 || {
    echo "FAILED gate-top verilator: C++ compile, see $log"
    echo "gate-top compile: $(resources $out/compile.time)"
    return 1
  }
  echo "gate-top verilate: $(resources $out/verilate.time)"
  echo "gate-top compile: $(resources $out/compile.time)"

  local test_args name status=0
  while read -r test_args; do
    [ -n "$test_args" ] || continue
    name=$(echo "$test_args" | sed -n 's/.*+test=\([^ ]*\).*/\1/p')
    name=${name:-top_test}
    log=$out/$name.log
    /usr/bin/time -v -o $out/$name.time env BS_BUILD=$PWD/$out bash -c "ulimit -v $memory_kb; \
      exec $mdir/sim $test_args" > $log 2>&1
    echo "gate-top run $name: $(resources $out/$name.time)"
    if grep -q "^TEST PASSED" $log && ! grep -q "TEST FAILED" $log; then
      echo "PASS   gate-top verilator ($test_args)"
    else
      echo "FAILED gate-top verilator ($test_args), see $log"
      grep -m 10 -i "error" $log
      status=1
    fi
  done <<< "$tests"
  return $status
}

# Icarus takes the sequential cells' own models, which start from X
run_icarus() {
  local log=$out/icarus.log
  local cell_models=$(echo $cells/*RVT*.v $cells/empty.v)
  /usr/bin/time -v -o $out/iverilog.time bash -c "ulimit -v $memory_kb; exec iverilog -g2012 \
    -o $out/tb_top_gate.vvp -s tb_top_gate $cell_models syn/models/asap7_fakeram_models.sv \
    $net dv/gate/tb_top_gate.sv" > $log 2>&1 || {
    echo "FAILED gate-top icarus: elaboration, see $log"
    echo "gate-top iverilog: $(resources $out/iverilog.time)"
    return 1
  }
  echo "gate-top iverilog: $(resources $out/iverilog.time)"
  /usr/bin/time -v -o $out/vvp.time bash -c "ulimit -v $memory_kb; \
    exec vvp -n $out/tb_top_gate.vvp" >> $log 2>&1
  echo "gate-top vvp: $(resources $out/vvp.time)"
  if grep -q "^PASS tb_top_gate" $log; then
    echo "PASS   gate-top icarus"
  else
    echo "FAILED gate-top icarus, see $log"
    grep -m 10 "ERROR\|FAIL" $log
    return 1
  fi
}

fail=0
case $mode in
  verilator) run_verilator || fail=1 ;;
  icarus) run_icarus || fail=1 ;;
  both)
    run_verilator || fail=1
    run_icarus || fail=1
    ;;
  *)
    echo "usage: $0 [verilator|icarus|both]"
    exit 2
    ;;
esac
exit $fail
