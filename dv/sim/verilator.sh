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
    # SIM_OPTIMIZE=0 compiles the model without optimization, three times faster for a testbench whose
    # runs are short; the runtime library keeps its own level
    quick=()
    [ "${SIM_OPTIMIZE:-1}" != 0 ] || quick=(-MAKEFLAGS "OPT_FAST=-O0")
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique \
      -j "${JOBS:-2}" -f "$filelist" --top-module "$top" -Mdir "$dir" -o "V$top" "${quick[@]}" \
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
