#!/usr/bin/env bash
# gate-level simulator driver: build FILELIST TOP DIR | run FILELIST TOP DIR SEED PLUSARGS..; GL_FILES names the netlist's file list
set -euo pipefail
mode=$1
filelist=$2
top=$3
dir=$4
shift 4
if [ ! -s "${GL_FILES:-}" ]; then
  echo "gate level: GL_FILES names no file list of a netlist"
  exit 1
fi

# the kit's cell models carry specify blocks for timing, which a netlist without delays must not run
gate_args=(-nospecify --timescale 1ns/1ps -f "$GL_FILES")
case "$mode" in
  build)
    mkdir -p "$dir"
    poppy sim --lint-only "${gate_args[@]}" -f "$filelist" --top "$top" > "$dir/build.log" 2>&1 || { tail -n 50 "$dir/build.log"; exit 1; }
    ;;
  run)
    seed=$1
    shift
    exec poppy sim "${gate_args[@]}" -f "$filelist" --top "$top" --seed "$seed" +seed="$seed" "$@"
    ;;
  *)
    echo "usage: $0 build|run FILELIST TOP DIR [SEED PLUSARGS..]" >&2
    exit 2
    ;;
esac
