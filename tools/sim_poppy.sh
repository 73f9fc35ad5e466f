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
    exec poppy sim -f "$filelist" --top "$top" --seed "$seed" +seed="$seed" "$@"
    ;;
  *)
    echo "usage: $0 build|run FILELIST TOP DIR [SEED PLUSARGS..]" >&2
    exit 2
    ;;
esac
