#!/usr/bin/env bash
# gate-level sources: gl_files.sh NETLIST DIR; writes DIR/sbr_top_netlist.v and the file list DIR/netlist.f
set -euo pipefail
netlist=${1:?usage: $0 NETLIST DIR}
dir=${2:?usage: $0 NETLIST DIR}
if [ ! -s "$netlist" ]; then
  echo "gate level: missing netlist $netlist"
  exit 1
fi
mkdir -p "$dir"
dir=$(cd -P "$dir" && pwd)

# the netlist's top is renamed so that it can sit beside the RTL hubs
sed 's/^module sbr_top\b/module sbr_top_netlist/' "$netlist" > "$dir/sbr_top_netlist.v"
if [ "$(grep -c '^module ' "$dir/sbr_top_netlist.v")" != 1 ] || ! grep -q '^module sbr_top_netlist\b' "$dir/sbr_top_netlist.v"; then
  echo "gate level: $netlist is not one flat module sbr_top"
  exit 1
fi

# cell models of the kit, read where they lie
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
{
  for model in "$cells"/*RVT*.v "$cells"/empty.v; do
    [ -f "$model" ] || { echo "gate level: missing cell models in $cells" >&2; exit 1; }
    echo "-v $model"
  done
  echo "$dir/sbr_top_netlist.v"
} > "$dir/netlist.f"
