#!/usr/bin/env bash
# =============================================================================
# sim.sh
# Builds and runs one testbench in the chosen simulator
# =============================================================================
#
# usage: sim.sh SIMULATOR WORKDIR FILELIST TOP SEED [PLUSARGS...]
#        sim.sh --names
#   SIMULATOR  poppy, verilator, or default (poppy)
#   --names    prints the simulator names this script takes
# Runs in WORKDIR; the caller reads the exit code and the log on stdout.
#
# Environment, Verilator only:
#   SIM_BUILD_DIR   build folder shared by every run of one testbench
#   SIM_BUILD_ONLY  1 to build and stop
#   SIM_BUILD_DONE  1 to run the build in SIM_BUILD_DIR as it is, so that a
#                   source edited during a campaign does not rebuild it
#   SIM_COVERAGE    1 for line, branch and covergroup coverage, written to
#                   WORKDIR/coverage.dat at the end of the run
#   SIM_START_STATE random (default) or zero, the value of every flop and
#                   memory before time zero

set -u

if [ "${1:-}" = --names ]; then
  echo "poppy verilator"
  exit 0
fi

here=$(cd "$(dirname "$0")" && pwd)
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
    if [ "${SIM_BUILD_ONLY:-0}" = 1 ]; then
      echo "poppy compiles at each run, nothing to build"
      exit 0
    fi
    exec poppy sim --timescale 1ns/1ps -F "$filelist" --top "$top" \
      --seed "$seed" +seed="$seed" "$@"
    ;;
  verilator)
    # Every flop and memory starts from a random value drawn from the run's
    # seed. --x-initial-edge lets the first fall of a reset that starts low
    # reach the flops behind it, as the level-sensitive reset does in silicon.
    # It also gives every clock a rising edge at time zero, so a testbench
    # must hold its resets low from time zero.
    jobs=${SIM_BUILD_JOBS:-4}
    objdir=$(realpath -m "${SIM_BUILD_DIR:-$workdir/obj}")
    options=(--main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style
             --timescale 1ns/1ps --x-assign unique --x-initial unique
             --x-initial-edge)

    # Statement reordering takes 60 % of Verilator's time on the top-level
    # testbench and gains its runs about 3 %, so it is off
    options+=(-fno-reorder)

    if [ "${SIM_COVERAGE:-0}" = 1 ]; then
      options+=(--coverage-line --coverage-user "$here/cover_scope.vlt")
    fi

    # Options of one testbench, in verilator.f beside its file list
    bench_options=$(dirname "$filelist")/verilator.f
    if [ -f "$bench_options" ]; then
      options+=(-F "$bench_options")
    fi
    mkdir -p "$objdir"

    # Runs of one testbench share SIM_BUILD_DIR. The lock lets the first run
    # build while the others wait, then rebuild nothing. The compile runs
    # after Verilator has exited rather than under --build, so that its
    # memory, over a gigabyte for the top level, is free while the compilers
    # run.
    #
    # The model's fast code is compiled at -O1 in place of Verilator's -Os.
    # The top-level testbench then runs about three times faster and
    # compiles in half the time, and -O2 compiles twice as long again for
    # no further speed.
    if [ "${SIM_BUILD_DONE:-0}" = 1 ]; then
      [ -x "$objdir/sim" ] || { echo "FATAL: no build in $objdir"; exit 1; }
    elif ! ( flock 9 &&
             verilator "${options[@]}" -F "$filelist" --top-module "$top" \
               -Mdir "$objdir" -o sim -j "$jobs" &&
             make -C "$objdir" -f "V$top.mk" -j "$jobs" OPT_FAST=-O1 ) \
           9> "$objdir/.lock" > build.log 2>&1; then
      cat build.log
      echo "FATAL: the testbench did not build"
      exit 1
    fi
    if [ "${SIM_BUILD_ONLY:-0}" = 1 ]; then
      tail -n 3 build.log
      exit 0
    fi
    case "${SIM_START_STATE:-random}" in
      random) start_state=2 ;;
      zero)   start_state=0 ;;
      *)      echo "FATAL: unknown start state '$SIM_START_STATE' (random or zero)"; exit 2 ;;
    esac
    run_options=(+verilator+seed+"$seed" +verilator+rand+reset+"$start_state")
    if [ "${SIM_COVERAGE:-0}" = 1 ]; then
      run_options+=(+verilator+coverage+file+coverage.dat)
    fi
    exec "$objdir/sim" "${run_options[@]}" +seed="$seed" "$@"
    ;;
  *)
    echo "FATAL: unknown simulator '$simulator' (poppy or verilator)"
    exit 2
    ;;
esac
