#!/usr/bin/env bash
# One gate-level run: "rtl" runs its testbench on the RTL in Verilator, "gate" on the
# run's netlist in Icarus, "verilator" on the netlist in Verilator. A testbench that
# compares with the RTL reads the vectors of the "rtl" run, which is made again first
# when the RTL or the testbench is newer.
# Usage: dv/gate/gate.sh rtl|gate|verilator <run>
set -uo pipefail
mode=$1
run=$2
pnr_dir=${GATE_PNR_DIR:-build/pnr}
synth_dir=${GATE_SYNTH_DIR:-build/synth}
verilator=${VERILATOR:-verilator}

line=$(awk -v run="$run" '$1 == run' dv/gate/runs.txt)
if [ -z "$line" ]; then
  echo "FAILED $run: not listed in dv/gate/runs.txt"
  exit 1
fi
set -- $line
bench=$2
shift 2
defines=""
for name in "$@"; do defines="$defines -D$name"; done
tb=tb_${bench}_gate
vec=$PWD/build/gate-rtl/$run.vec
uses_vectors=0
grep -q bs_gate_vec.svh dv/gate/$tb.sv && uses_vectors=1

run_rtl() {
  local log=build/gate-rtl/$run.log
  mkdir -p build/gate-rtl
  $verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -Idv/gate \
    -DBS_GATE_RTL -DBS_GATE_LAYOUT $defines --top-module $tb -f dv/gate/flat/$bench.f \
    --Mdir build/gate-rtl/$run -o sim > $log 2>&1 \
    && build/gate-rtl/$run/sim +vec=$vec >> $log 2>&1
  grep -q "^PASS $tb" $log
}

# Resources of a step from the report of /usr/bin/time -v
resources() {
  awk -F': ' '/Elapsed \(wall clock\)/ { wall = $2 } /Maximum resident/ { peak = $2 }
    /User time/ { user = $2 } /System time/ { sys = $2 }
    END { printf "%s wall, %.0f processor s, peak %.0f MB\n", wall, user + sys, peak / 1000 }' "$1"
}

# The netlist in Verilator, rewritten with one statement per cell as for make gate-top
# unless GATE_CELLS=models, with the flop models of make gate-top. GATE_VERILATOR_ARGS
# adds options, to compare their cost.
run_verilator() {
  local dir=build/gate-verilator/$run
  local cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
  local models="$cells/asap7sc7p5t_AO_RVT_TT_201020.v $cells/asap7sc7p5t_INVBUF_RVT_TT_201020.v
    $cells/asap7sc7p5t_OA_RVT_TT_201020.v $cells/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
    $cells/dff.v $cells/empty.v syn/models/asap7_dff_verilator.v"
  local sources
  local step
  models=$(echo $models)
  sources="$models $net"
  rm -rf $dir
  mkdir -p $dir
  : > $log
  case ${GATE_CELLS:-assign} in
    assign)
      sources=$dir/netlist_assigns.v
      python3 dv/gate/netlist_assigns.py $net $models > $sources 2>> $log || return
      ;;
    models) ;;
    *)
      echo "GATE_CELLS is assign or models, not $GATE_CELLS" >> $log
      return
      ;;
  esac

  /usr/bin/time -v -o $dir/verilate.time $verilator --main --exe --timing --assert -Wno-fatal \
    -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --x-assign unique --x-initial unique \
    --output-split 5000 --output-split-cfuncs 5000 -j 2 ${GATE_VERILATOR_ARGS:-} -Idv/gate \
    $size $defines --Mdir $dir/obj --top-module $tb -o sim rtl/pkg/bs_pkg.sv \
    syn/models/asap7_fakeram_models.sv $sources dv/gate/$tb.sv >> $log 2>&1 \
    && /usr/bin/time -v -o $dir/compile.time make -C $dir/obj -f V$tb.mk -j 2 OPT_FAST=-O1 \
      OPT_GLOBAL=-O2 OPT_SLOW= >> $log 2>&1 \
    && /usr/bin/time -v -o $dir/run.time $dir/obj/sim +vec=$vec >> $log 2>&1
  for step in verilate compile run; do
    [ -s $dir/$step.time ] && echo "$run $step: $(resources $dir/$step.time)"
  done
}

start=$(date +%s)
if [ "$mode" = rtl ]; then
  log=build/gate-rtl/$run.log
  run_rtl
else
  log=build/$([ "$mode" = verilator ] && echo gate-verilator || echo gate)/$run.log
  mkdir -p $(dirname $log)
  # Sources of the RTL run: its file list, with the lists it names expanded
  sources="dv/gate/flat/$bench.f dv/gate/bs_gate_vec.svh"
  for item in $(cat dv/gate/flat/$bench.f); do
    case $item in
      -f) ;;
      *.f) sources="$sources $item $(cat $item)" ;;
      *) sources="$sources $item" ;;
    esac
  done
  if [ $uses_vectors = 1 ] && { [ ! -s "$vec" ] || [ -n "$(find $sources -newer "$vec" -print -quit)" ]; }; then
    echo "$run: vectors from the RTL"
    if ! run_rtl; then
      echo "FAILED $run: the RTL run failed, see build/gate-rtl/$run.log"
      exit 1
    fi
  fi

  # Finished layout, else the synthesis of that run, else the full-size synthesis
  base=$pnr_dir/$run/results/asap7/$run/base
  size=-DBS_GATE_LAYOUT
  if [ -s $base/6_final.v ]; then
    net=$base/6_final.v
  elif [ -s $base/1_2_yosys.v ]; then
    net=$base/1_2_yosys.v
  else
    net=$synth_dir/$run/results/asap7/$run/base/1_2_yosys.v
    size=
  fi
  if [ ! -s $net ]; then
    echo "FAILED $run: no netlist in $base or $net"
    exit 1
  fi
  echo "$run: $net"
  if [ "$mode" = verilator ]; then
    run_verilator
  else
    iverilog -g2012 $size $defines -Idv/gate -o build/gate/$run.vvp -s $tb rtl/pkg/bs_pkg.sv \
      $STDCELL_V syn/models/asap7_fakeram_models.sv $net dv/gate/$tb.sv > $log 2>&1 \
      && vvp -n build/gate/$run.vvp +vec=$vec >> $log 2>&1
  fi
fi

seconds=$(($(date +%s) - start))
if grep -q "^PASS $tb" $log; then
  echo "PASS   $run, $seconds s"
else
  echo "FAILED $run, $seconds s, see $log"
  tail -5 $log
  exit 1
fi
