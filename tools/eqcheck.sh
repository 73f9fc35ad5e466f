#!/usr/bin/env bash
# equivalence driver: eqcheck.sh NETLIST STAGES [DIR]; proves NETLIST equal to the default build of EQ_TOP
# (sbr_top unless given) from EQ_FILELIST (rtl/sbr_top.f unless given)
set -euo pipefail
netlist=${1:?usage: $0 NETLIST STAGES [DIR]}
stages=${2:?usage: $0 NETLIST STAGES [DIR]}
dir=${3:-build/eq}
top=${EQ_TOP:-sbr_top}
filelist=${EQ_FILELIST:-rtl/sbr_top.f}

for input in "$netlist" "$stages"; do
  if [ ! -e "$input" ]; then
    echo "eqcheck: missing input $input"
    exit 1
  fi
done
if [ ! -s "$stages/ladder.txt" ]; then
  echo "eqcheck: $stages holds no stages of a synthesis run"
  exit 1
fi

# the checker refuses paths through links and inputs in its own folder
mkdir -p "$dir"
dir=$(cd -P "$dir" && pwd)
rm -rf "$dir/in"
mkdir -p "$dir/in"
rm -f "$dir/report.json" "$dir/eq.log" "$dir/run.log"
lib_dir=$(readlink -f "$FLOW_HOME/platforms/asap7/lib/NLDM")
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeram7_256x32.lib"
)
cp -L "$netlist" "$dir/in/net.v"
cp -rL "$stages" "$dir/in/stages"

# reference of the default build
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
${GATESYN:-gatesyn} ref --top "$top" "${lib_args[@]}" -o "$dir/in/ref.v" --findings "$dir/in/findings.txt" \
  -f "$filelist" > "$dir/ref.log" 2>&1 || {
  tail -n 20 "$dir/ref.log"
  echo "eqcheck: no reference, see $dir/ref.log"
  exit 1
}
if grep -q '^stop' "$dir/in/findings.txt"; then
  grep '^stop' "$dir/in/findings.txt"
  exit 1
fi

# tap, filler and decap cells of the layout have no pins and no logic
physical=$(sed -n 's/^[[:space:]]*\(\(TAPCELL\|FILLER\|DECAP\)[A-Za-z0-9_]*\)[[:space:]].*/\1/p' "$dir/in/net.v" | sort -u | paste -sd, -)

job="$dir/job.yaml"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: [%s]\n" "$(printf "'%s', " "${libs[@]}" | sed 's/, $//')"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/stages']"
  if [ -n "$physical" ]; then
    echo "ignored_cells: [$physical]"
  fi
  echo "threads: ${EQ_THREADS:-2}"
  echo "budget_wall_s: ${EQ_BUDGET_S:-3600}"
  echo "report_json: report.json"
  echo "log_file: eq.log"
} > "$job"

start=$(date +%s)
status=0
(cd "$dir" && ${EQCHECK:-eqcheck} --config job.yaml) > "$dir/run.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
grep 'Verdict:' "$dir/run.log" || tail -n 20 "$dir/run.log"
echo "eqcheck $(basename "$netlist"): exit $status after $seconds s, see $dir/run.log"
exit "$status"
