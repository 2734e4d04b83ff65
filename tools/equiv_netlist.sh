#!/usr/bin/env bash
# Proves a netlist equal to its RTL with the equivalence checker
set -euo pipefail

top=
netlist=
stages=
out=
budget=1800
libs=()
while [[ $# -gt 0 ]]; do
  case $1 in
    --top) top=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --stages) stages=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --budget) budget=$2; shift 2 ;;
    --lib) libs+=("$2"); shift 2 ;;
    --) shift; break ;;
    *) echo "equiv_netlist: unknown option $1" >&2; exit 2 ;;
  esac
done
for need in top netlist stages out; do
  if [[ -z ${!need} ]]; then
    echo "equiv_netlist: --$need is missing" >&2
    exit 2
  fi
done

# The checker refuses inputs in its own folder and paths through links, so inputs are copied one folder below
out=$(realpath -m "$out")
rm -rf "$out"
mkdir -p "$out/in"
cp "$(realpath "$netlist")" "$out/in/net.v"
cp -r "$(realpath "$stages")" "$out/in/stages"
ref_libs=()
for lib in "${libs[@]}"; do
  ref_libs+=(--lib "$(realpath "$lib")")
done
gatesyn ref --top "$top" "${ref_libs[@]}" -o "$out/in/ref.v" --findings "$out/in/findings.txt" "$@" > "$out/ref.log" 2>&1

lib_list=
for lib in "${libs[@]}"; do
  lib_list+="${lib_list:+, }'$(realpath "$lib")'"
done
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $budget
report_json: 'report.json'
JOB

cd "$out"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
grep -h 'Verdict' eqcheck.log || true
echo "$status" > status
exit "$status"
