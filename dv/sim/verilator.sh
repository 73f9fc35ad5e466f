#!/usr/bin/env bash
# simulator driver: build FILELIST TOP DIR | run FILELIST TOP DIR SEED PLUSARGS..
set -euo pipefail
mode=$1
filelist=$2
top=$3
dir=$4
shift 4
case "$mode" in
  build)
    mkdir -p "$dir"
    # the model at -O1 builds in half the time of the default -Os and runs as fast; SIM_OPTIMIZE=0 leaves
    # optimization out for a testbench whose runs are short, and the runtime library keeps its own level
    level=-O1
    [ "${SIM_OPTIMIZE:-1}" != 0 ] || level=-O0
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique \
      -j "${JOBS:-2}" -f "$filelist" --top-module "$top" -Mdir "$dir" -o "V$top" -MAKEFLAGS "OPT_FAST=$level" \
      ${VERILATOR_EXTRA:-} > "$dir/build.log" 2>&1 || { tail -50 "$dir/build.log"; exit 1; }
    ;;
  run)
    seed=$1
    shift
    # every variable starts random from the run seed, the only seed this simulator takes, so SIM_START_SEED is unused
    if [ "${SIM_START:-random}" != random ]; then
      echo "$0: start=${SIM_START} not supported, this simulator has no unknown values" >&2
      exit 2
    fi
    exec "$dir/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" "$@"
    ;;
  *)
    echo "usage: $0 build|run FILELIST TOP DIR [SEED PLUSARGS..]" >&2
    exit 2
    ;;
esac
