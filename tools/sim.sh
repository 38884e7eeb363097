#!/usr/bin/env bash
# =============================================================================
# sim.sh
# Builds and runs one testbench in the chosen simulator
# =============================================================================
#
# usage: sim.sh SIMULATOR WORKDIR FILELIST TOP SEED [PLUSARGS...]
#   SIMULATOR  poppy, verilator, or default (poppy)
# Runs in WORKDIR; the caller reads the exit code and the log on stdout.

set -u

simulator=$1
workdir=$2
filelist=$3
top=$4
seed=$5
shift 5

[ "$simulator" = default ] && simulator=poppy
mkdir -p "$workdir"
cd "$workdir" || exit 2

case "$simulator" in
  poppy)
    exec poppy sim --timescale 1ns/1ps -F "$filelist" --top "$top" \
      --seed "$seed" +seed="$seed" "$@"
    ;;
  verilator)
    # Runs of one testbench share SIM_BUILD_DIR when it is set. The lock
    # lets the first run build while the others wait, then rebuild nothing.
    jobs=${SIM_BUILD_JOBS:-2}
    objdir=${SIM_BUILD_DIR:-$workdir/obj}
    mkdir -p "$objdir"
    if ! flock "$objdir/.lock" verilator --binary --timing --assert -Wno-fatal \
        -Wno-lint -Wno-style --timescale 1ns/1ps -F "$filelist" \
        --top-module "$top" -Mdir "$objdir" -o sim -j "$jobs" > build.log 2>&1; then
      cat build.log
      echo "FATAL: the testbench did not build"
      exit 1
    fi
    exec "$objdir/sim" +verilator+seed+"$seed" +seed="$seed" "$@"
    ;;
  *)
    echo "FATAL: unknown simulator '$simulator' (poppy or verilator)"
    exit 2
    ;;
esac
