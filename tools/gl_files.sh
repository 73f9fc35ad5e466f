#!/usr/bin/env bash
# gate-level sources: gl_files.sh DIR MODULE=NETLIST ..; writes DIR/MODULE_netlist.v for each netlist and the file list DIR/netlist.f
set -euo pipefail
dir=${1:?usage: $0 DIR MODULE=NETLIST ..}
shift
[ $# -gt 0 ] || { echo "usage: $0 DIR MODULE=NETLIST .." >&2; exit 2; }
mkdir -p "$dir"
dir=$(cd -P "$dir" && pwd)

# each netlist's top is renamed so that it can sit beside the RTL of the same module
sources=()
for pair in "$@"; do
  module=${pair%%=*}
  netlist=${pair#*=}
  if [ -z "$module" ] || [ "$module" = "$pair" ]; then
    echo "usage: $0 DIR MODULE=NETLIST .." >&2
    exit 2
  fi
  if [ ! -s "$netlist" ]; then
    echo "gate level: missing netlist $netlist"
    exit 1
  fi
  out="$dir/${module}_netlist.v"
  sed "s/^module ${module}\\b/module ${module}_netlist/" "$netlist" > "$out"
  if [ "$(grep -c '^module ' "$out")" != 1 ] || ! grep -q "^module ${module}_netlist\\b" "$out"; then
    echo "gate level: $netlist is not one flat module $module"
    exit 1
  fi
  sources+=("$out")
done

# cell models of the kit, read where they lie
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
{
  for model in "$cells"/*RVT*.v "$cells"/empty.v; do
    [ -f "$model" ] || { echo "gate level: missing cell models in $cells" >&2; exit 1; }
    echo "-v $model"
  done
  printf '%s\n' "${sources[@]}"
} > "$dir/netlist.f"
