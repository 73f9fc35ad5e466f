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
    poppy sim --lint-only -f "$filelist" --top "$top" > "$dir/build.log" 2>&1 || { cat "$dir/build.log"; exit 1; }
    ;;
  run)
    seed=$1
    shift
    # SIM_START=random runs every instance of the modules in SIM_START_MODULE (names separated by
    # spaces or commas) in two states from values drawn with SIM_START_SEED. Poppy takes one such seed
    # a run and draws each instance's values from it and the instance path, and it takes one
    # --two-state-module per module. Without SIM_START, or with x, the whole design starts unknown.
    start=()
    case "${SIM_START:-x}" in
      x) ;;
      random)
        [ -n "${SIM_START_MODULE:-}" ] || { echo "$0: SIM_START=random needs SIM_START_MODULE" >&2; exit 2; }
        start=(--two-state=random:"${SIM_START_SEED:-$seed}")
        for module in ${SIM_START_MODULE//,/ }; do
          start+=(--two-state-module "$module")
        done
        ;;
      *)
        echo "$0: unknown start ${SIM_START}" >&2
        exit 2
        ;;
    esac
    # one thread a run: the runners give each run one job slot, and a chain test took 8 to 18% less CPU
    # time this way, with the same output
    exec poppy sim --threads 1 --build-threads 1 -f "$filelist" --top "$top" --seed "$seed" +seed="$seed" \
      "${start[@]}" "$@"
    ;;
  *)
    echo "usage: $0 build|run FILELIST TOP DIR [SEED PLUSARGS..]" >&2
    exit 2
    ;;
esac
