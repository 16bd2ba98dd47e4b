#!/usr/bin/env bash
# usage: join.sh --top TOP --units "UNIT.." --pnr DIR --out DIR --sdc FILE --script FILE
#                [--lib FILE..] [--timing-lib FILE..] [--dont-use PATTERN..] SOURCES | -f LIST
set -euo pipefail

syn=${SYN_EXE:-gatesyn}
pnr=${PNR_EXE:-laypnr}
here=$(dirname "$0")
top=""
units=""
pnr_dir=""
out=""
sdc=""
script=""
libs=()
timing_libs=()
dont_use=()
sources=()

usage() {
  echo "usage: join.sh --top TOP --units \"UNIT..\" --pnr DIR --out DIR --sdc FILE --script FILE [--lib FILE..] [--timing-lib FILE..] SOURCES" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2; shift 2 ;;
    --units) units=$2; shift 2 ;;
    --pnr) pnr_dir=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --sdc) sdc=$2; shift 2 ;;
    --script) script=$2; shift 2 ;;
    --lib) libs+=("$2"); shift 2 ;;
    --timing-lib) timing_libs+=("$2"); shift 2 ;;
    --dont-use) dont_use+=("$2"); shift 2 ;;
    *) sources+=("$1"); shift ;;
  esac
done
if [ -z "$top" ] || [ -z "$units" ] || [ -z "$pnr_dir" ] || [ -z "$out" ] || [ -z "$sdc" ] || [ -z "$script" ] ||
  [ "${#libs[@]}" -eq 0 ] || [ "${#timing_libs[@]}" -eq 0 ] || [ "${#sources[@]}" -eq 0 ]; then
  usage
fi
command -v "$syn" > /dev/null || { echo "join.sh: $syn is not on PATH" >&2; exit 2; }
command -v "$pnr" > /dev/null || { echo "join.sh: $pnr is not on PATH" >&2; exit 2; }
for file in "$sdc" "$script" "${libs[@]}" "${timing_libs[@]}"; do
  [ -f "$file" ] || { echo "join.sh: $file does not exist" >&2; exit 2; }
done
rm -rf "$out"
mkdir -p "$out"

# The units take type parameters, which a black box can't be given, so the design is first
# elaborated with its hierarchy, where each set of parameters is a module of its own.
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
"$syn" elab --top "$top" --keep-hier --ignore-assertions "${lib_args[@]}" -o "$out/elab.sv" "${sources[@]}" \
  > "$out/elab.log" 2>&1 || { echo "join.sh: elaboration failed, see $out/elab.log" >&2; exit 1; }

# every instance of the top by its module, the units' variants as black boxes
boxes=()
while read -r module; do
  unit=${module%%__*}
  if [[ " $units " == *" $unit "* ]]; then
    boxes+=("$module")
  fi
done < <(awk -v top="$top" '$0 ~ "^module " top "\\(" { inside = 1; next }
  inside && /^endmodule/ { exit }
  inside && /^  [A-Za-z_][A-Za-z0-9_]* / { print $1 }' "$out/elab.sv" | sort -u)
for unit in $units; do
  printf '%s\n' "${boxes[@]}" | grep -q -E "^$unit(__[0-9a-f]+)?$" ||
    { echo "join.sh: $top has no instance of $unit" >&2; exit 1; }
done
box_args=()
for box in "${boxes[@]}"; do
  box_args+=(--blackbox "$box")
done
dont_use_args=()
for pattern in "${dont_use[@]}"; do
  dont_use_args+=(--dont-use "$pattern")
done
"$here/synth.sh" --top "$top" --sdc "$sdc" --out "$out/synth" "${lib_args[@]}" "${dont_use_args[@]}" \
  "${box_args[@]}" "$out/elab.sv" > "$out/synth.out" 2>&1 ||
  { cat "$out/synth.out" >&2; echo "join.sh: synthesis of the top failed" >&2; exit 1; }

# Each unit is laid out once, at its default parameters, and that layout stands for every variant.
sed -E 's/^(  [A-Za-z_][A-Za-z0-9_]*)__[0-9a-f]+ /\1 /' "$out/synth/netlist.v" > "$out/top.v"

netlists=("$out/top.v")
parasitics=()
missing=()
for unit in $units; do
  base=$pnr_dir/$unit/layout/results/asap7/$unit/base
  if [ ! -s "$base/6_final.v" ] || [ ! -s "$base/6_final.spef" ]; then
    missing+=("$unit")
    continue
  fi
  netlists+=("$base/6_final.v")
  while read -r instance; do
    parasitics+=("$instance" "$base/6_final.spef")
  done < <(awk -v unit="$unit" '$1 == unit && $3 == "(" { name = $2; sub(/^\\/, "", name); print name }' "$out/top.v")
done

start=$(date +%s)
status=0
JOIN_TOP=$top JOIN_LIBS="${timing_libs[*]}" JOIN_NETLISTS="${netlists[*]}" JOIN_PARASITICS="${parasitics[*]}" \
  JOIN_COMPLETE=$([ "${#missing[@]}" -eq 0 ] && echo 1 || echo 0) JOIN_MISSING="${missing[*]}" \
  JOIN_SDC=$sdc JOIN_REPORT=$out/join.txt \
  "$pnr" -exit "$script" > "$out/join.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
echo "$seconds" > "$out/run_time_s"
if [ "$status" != 0 ]; then
  grep -E '^(\[ERROR|Error)' "$out/join.log" | head -10 >&2 || true
  echo "join.sh: timing of the joined units exited with $status after $seconds s, see $out/join.log" >&2
  exit 1
fi
# with every unit there, a net that is read and has no driver is a fault of the join
if [ "${#missing[@]}" -eq 0 ] && grep -q 'STA-9702' "$out/join.log"; then
  grep 'STA-9702' "$out/join.log" >&2
  echo "join.sh: the joined design has nets without a driver, see $out/join.log" >&2
  exit 1
fi
if [ "${#missing[@]}" -gt 0 ]; then
  echo "join.sh: $top timed in $seconds s without ${missing[*]}, which have no routed netlist or parasitics"
else
  echo "join.sh: $top timed in $seconds s"
fi
