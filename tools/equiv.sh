#!/usr/bin/env bash
# usage: equiv.sh --top TOP --synth DIR --netlist FILE --out DIR --clock NAME [--lib FILE..] [--wall SECONDS]
set -euo pipefail

eq=${EQ_EXE:-eqcheck}
top=""
synth=""
netlist=""
out=""
clocks=()
libs=()
wall=3600

usage() {
  echo "usage: equiv.sh --top TOP --synth DIR --netlist FILE --out DIR --clock NAME [--lib FILE..] [--wall SECONDS]" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2; shift 2 ;;
    --synth) synth=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --clock) clocks+=("$2"); shift 2 ;;
    --lib) libs+=("$2"); shift 2 ;;
    --wall) wall=$2; shift 2 ;;
    *) usage ;;
  esac
done
if [ -z "$top" ] || [ -z "$synth" ] || [ -z "$netlist" ] || [ -z "$out" ] || [ "${#clocks[@]}" -eq 0 ]; then
  usage
fi
command -v "$eq" > /dev/null || { echo "equiv.sh: $eq is not on PATH" >&2; exit 2; }
for file in "$synth/reference.v" "$synth/reference.v.boxes" "$synth/findings.txt" "$netlist" "${libs[@]}"; do
  [ -f "$file" ] || { echo "equiv.sh: $file does not exist" >&2; exit 2; }
done
[ -d "$synth/stages" ] || { echo "equiv.sh: no stages in $synth" >&2; exit 2; }

# the checker takes real paths, with its inputs one folder below its own
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$synth/reference.v" "$synth/reference.v.boxes" "$synth/findings.txt" "$out/in/"
cp "$netlist" "$out/in/netlist.v"
cp -r "$synth/stages" "$out/in/stages"
lib_list=""
for lib in "${libs[@]}"; do
  case "$lib" in
    *.gz) gunzip -c "$lib" > "$out/in/$(basename "$lib" .gz)" ;;
    *) cp "$lib" "$out/in/" ;;
  esac
  lib_list+="${lib_list:+, }'in/$(basename "$lib" .gz)'"
done
clock_list=""
for clock in "${clocks[@]}"; do
  clock_list+="${clock_list:+, }'$clock'"
done

# an x of the reference is matched as it stands, so findings of x are not let off
{
  echo "input_paths:"
  echo "  - ['in/reference.v', 'in/reference.v.boxes']"
  echo "  - ['in/netlist.v', 'in/reference.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$lib_list]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: [$clock_list]"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $wall"
  echo "report_json: 'report.json'"
} > "$out/job.yaml"

start=$(date +%s)
status=0
(cd "$out" && "$eq" --config job.yaml) > "$out/check.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
case "$status" in
  0) result="equivalent" ;;
  1) result="not_equivalent" ;;
  2) result="undecided" ;;
  *) result="not_run_exit_$status" ;;
esac
echo "$result $seconds" > "$out/result.txt"
echo "equiv.sh: $top: $result after $seconds s"
[ "$status" = 0 ]
