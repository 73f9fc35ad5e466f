#!/usr/bin/env bash
# layout driver: pnr.sh TOP CONFIG [DIR], by default build/pnr; SYNTH_FILELIST and SYNTH_SDC go to synth.sh
set -euo pipefail
top=${1:?usage: $0 TOP CONFIG [DIR]}
config=$(realpath "${2:?usage: $0 TOP CONFIG [DIR]}")
dir=${3:-build/pnr}
cores=${NUM_CORES:-4}
laypnr=${LAYPNR:-$(command -v laypnr || true)}
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
if [ -z "$laypnr" ] || [ ! -x "$laypnr" ]; then
  echo "pnr: laypnr not found"
  exit 1
fi

synth_dir=$dir/synth
work=$(realpath -m "$dir/flow")
results=$work/results/asap7/$top/base
read -r -a sdc_files <<< "${SYNTH_SDC:-syn/$top.sdc syn/${top}_synth.sdc}"
start=$(date +%s)

# synthesis with the inner stages kept for eqcheck
rm -rf "$synth_dir/stages"
mkdir -p "$synth_dir/stages"
SYNTH_DIR=$synth_dir SYNTH_STAGES=$synth_dir/stages SYNTH_THREADS=$cores SYNTH_SDC="${sdc_files[*]}" \
  tools/synth.sh "$top" > /dev/null
netlist=$(realpath "$synth_dir/$top.v")
synth_done=$(date +%s)

flow_make() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" \
    OPENROAD_EXE="$laypnr" NUM_CORES="$cores" SYNTH_NETLIST_FILES="$netlist" "$@"
}

# A new netlist, SDC or flow setting starts the flow from an empty folder.
# Later calls pass the flow's copies of netlist and SDC with -o, because the
# copy step has no stamp of its own and would otherwise redo every stage.
inputs=("$netlist" "${sdc_files[@]}" "$config" syn/final_checks.tcl)
fresh=0
for file in "${inputs[@]}"; do
  cmp -s "$file" "$work/inputs/$(basename "$file")" || fresh=1
done
if [ $fresh = 1 ]; then
  rm -rf "$work"
  mkdir -p "$work/inputs"
  flow_make "$results/1_2_yosys.v" "$results/1_2_yosys.sdc" > "$dir/flow_synth.log" 2>&1 || {
    tail -n 40 "$dir/flow_synth.log"
    exit 1
  }
  cp "${inputs[@]}" "$work/inputs/"
fi
flow_make -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish > "$dir/flow.log" 2>&1 || {
  tail -n 40 "$dir/flow.log"
  echo "pnr $top: flow failed, see $dir/flow.log"
  exit 1
}
flow_done=$(date +%s)

echo "pnr $top: synthesis $((synth_done - start)) s, layout $((flow_done - synth_done)) s on $cores cores"
