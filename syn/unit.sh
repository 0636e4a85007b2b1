#!/usr/bin/env bash
# Synthesize one unit of the layout build (or, with BS_SIZE=full, of the full-size build)
# on its own and time it after floorplan.
# Usage: syn/unit.sh <module> [orfs-target]   (run from the repository, or set BS_ROOT)
# A sub-module takes its parameters from BS_PARAMS and its run name from BS_NAME, for
# example BS_NAME=bs_msr_scale2 BS_PARAMS="S0 2 MAX_WIDTH 320" syn/unit.sh bs_msr_scale.
set -euo pipefail
top=$1
target=${2:-floorplan}
name=${BS_NAME:-$top}
root=${BS_ROOT:-$PWD}
flow=${FLOW_HOME:-/opt/orfs/flow}
work=${BS_WORK:-$root/build/pnr}/$name

# Parameters of the build, only those each unit declares
if [ "${BS_SIZE:-layout}" = full ]; then
  case $top in
    bs_regs | bs_adm) params="QUEUE_DEPTH 64" ;;
    *) params="" ;;
  esac
else
  case $top in
    bs_regs) params="NUM_STREAMS 2 NUM_ENGINES 1 MAX_WIDTH 320 DET_LANES 1 QUEUE_DEPTH 64 MATCH_PTS 256" ;;
    bs_det | bs_nms) params="NUM_STREAMS 2 MAX_WIDTH 320 DET_LANES 1" ;;
    bs_iig | bs_msr) params="MAX_WIDTH 320" ;;
    bs_adm) params="MAX_WIDTH 320 QUEUE_DEPTH 64" ;;
    bs_sched | bs_sri | bs_wr) params="NUM_STREAMS 2 NUM_ENGINES 1" ;;
    bs_match) params="NUM_STREAMS 2 MAX_WIDTH 320 MATCH_PTS 256" ;;
    *) params="" ;;
  esac
fi
params=${BS_PARAMS-$params}

make -C "$flow" DESIGN_CONFIG="$root/syn/config.mk" BS_ROOT="$root" WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-2}" BS_TOP="$top" BS_NICKNAME="$name" BS_PARAMS="$params" \
  SYNTH_MEMORY_MAX_BITS="${SYNTH_MEMORY_MAX_BITS:-8192}" "$target"
