#!/usr/bin/env bash
# usage: synth.sh --top TOP --sdc FILE --out DIR [--lib FILE..] [--dont-use PATTERN..]
#                 [--blackbox MODULE..] [--for-check] [+define+NAME..] [-v FILE..] SOURCES | -f LIST
set -euo pipefail

syn=${SYN_EXE:-gatesyn}
top=""
sdc=""
out=""
libs=()
dont_use=()
blackboxes=()
defines=()
library_files=()
sources=()
for_check=0

usage() {
  echo "usage: synth.sh --top TOP --sdc FILE --out DIR [--lib FILE..] [--dont-use PATTERN..] SOURCES" >&2
  exit 2
}

# file lists: one word a line, // and # comments
add_list() {
  local list=$1 word
  [ -f "$list" ] || { echo "synth.sh: no file list $list" >&2; exit 2; }
  while read -r word; do
    add_word "$word"
  done < <(sed -e 's#//.*##' -e 's/#.*//' "$list" | tr -s '[:space:]' '\n' | grep -v '^$')
}

pending=""
add_word() {
  local word=$1
  if [ -n "$pending" ]; then
    local option=$pending
    pending=""
    case "$option" in
      -f) add_list "$word" ;;
      -v) library_files+=("$word") ;;
    esac
    return
  fi
  case "$word" in
    -f | -v) pending=$word ;;
    +define+*)
      local names=${word#+define+}
      IFS=+ read -r -a names_list <<< "$names"
      defines+=("${names_list[@]}")
      ;;
    -* | +*)
      echo "synth.sh: unknown source option $word" >&2
      exit 2
      ;;
    *) sources+=("$word") ;;
  esac
}

while [ $# -gt 0 ]; do
  case "$1" in
    --top)
      top=$2
      shift 2
      ;;
    --sdc)
      sdc=$2
      shift 2
      ;;
    --out)
      out=$2
      shift 2
      ;;
    --lib)
      libs+=("$2")
      shift 2
      ;;
    --dont-use)
      dont_use+=("$2")
      shift 2
      ;;
    --blackbox)
      blackboxes+=("$2")
      shift 2
      ;;
    --for-check)
      for_check=1
      shift
      ;;
    *)
      add_word "$1"
      shift
      ;;
  esac
done
[ -z "$pending" ] || usage
if [ -z "$top" ] || [ -z "$sdc" ] || [ -z "$out" ] || [ "${#libs[@]}" -eq 0 ] || [ "${#sources[@]}" -eq 0 ]; then
  usage
fi
for file in "${libs[@]}" "$sdc" "${sources[@]}" "${library_files[@]}"; do
  [ -f "$file" ] || { echo "synth.sh: $file does not exist" >&2; exit 2; }
done

mkdir -p "$out"
rm -f "$out"/{netlist.v,summary.txt,report.txt,estimate.txt,paths.txt,memories.txt,cells.txt,synth.log}
rm -rf "$out"/{reference.v,reference.v.boxes,findings.txt,stages}

# the first library sets the units, so the macros' come last in the list given
script=$out/synth.tcl
{
  echo "set_thread_count $(nproc)"
  for lib in "${libs[@]}"; do
    printf 'read_liberty {%s}\n' "$lib"
  done
  if [ "${#dont_use[@]}" -gt 0 ]; then
    printf 'set_dont_use {%s}\n' "${dont_use[*]}"
  fi
  printf 'read_rtl -top %s' "$top"
  for name in "${defines[@]}"; do
    printf ' -define %s' "$name"
  done
  for name in "${blackboxes[@]}"; do
    printf ' -blackbox %s' "$name"
  done
  for file in "${library_files[@]}"; do
    printf ' -library_file {%s}' "$file"
  done
  for file in "${sources[@]}"; do
    printf ' {%s}' "$file"
  done
  echo
  echo "set_design_rules -same_polarity"
  printf 'read_sdc -read_dir {%s} {%s}\n' "$(dirname "$sdc")" "$sdc"
  # the stages guide equivalence checking and the reference is what it proves against
  if [ "$for_check" = 1 ]; then
    printf 'synthesize -stages {%s}\n' "$out/stages"
    printf 'write_reference -findings {%s} {%s}\n' "$out/findings.txt" "$out/reference.v"
  else
    echo "synthesize"
  fi
  printf 'report_results > {%s}\n' "$out/report.txt"
  printf 'report_estimate -path_count 4 > {%s}\n' "$out/estimate.txt"
  printf 'report_checks -path_count 10 > {%s}\n' "$out/paths.txt"
  printf 'report_memories > {%s}\n' "$out/memories.txt"
  printf 'report_cell_usage > {%s}\n' "$out/cells.txt"
  printf 'write_netlist {%s}\n' "$out/netlist.v"
} > "$script"

start=$(date +%s)
status=0
"$syn" "$script" > "$out/synth.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
if [ "$status" != 0 ]; then
  grep -E '^(ERROR|Error)' "$out/synth.log" | head -20 >&2 || true
  echo "synth.sh: $top: synthesis exited with $status after $seconds s, see $out/synth.log" >&2
  exit 1
fi

# the result note gives cells, registers, area and the slack by the layout estimate
result=$(grep -E '\[FLOW-040\]' "$out/synth.log" | tail -1 || true)
path=$(grep -E '\[FLOW-046\]' "$out/synth.log" | tail -1 || true)
pattern='([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+); the clock of ([0-9.]+) ps is (met with|missed by) (-?[0-9.]+) ps'
if ! [[ $result =~ $pattern ]]; then
  echo "synth.sh: $top: no result line could be read, see $out/synth.log" >&2
  exit 1
fi
cells=${BASH_REMATCH[1]}
registers=${BASH_REMATCH[2]}
area=${BASH_REMATCH[3]}
period=${BASH_REMATCH[4]}
slack=${BASH_REMATCH[6]}
if [ "${BASH_REMATCH[5]}" = "missed by" ]; then
  slack=-$slack
fi
path_pattern='latest path runs from (.+) to ([^;]+);'
if ! [[ $path =~ $path_pattern ]]; then
  echo "synth.sh: $top: the latest path could not be read, see $out/synth.log" >&2
  exit 1
fi
path_from=${BASH_REMATCH[1]}
path_to=${BASH_REMATCH[2]}
if [ ! -s "$out/netlist.v" ] || [ ! -s "$out/estimate.txt" ]; then
  echo "synth.sh: $top: netlist or estimate missing in $out" >&2
  exit 1
fi

{
  echo "unit $top"
  echo "sdc $sdc"
  echo "period_ps $period"
  echo "cells $cells"
  echo "registers $registers"
  echo "area_um2 $area"
  echo "slack_ps $slack"
  echo "path_from $path_from"
  echo "path_to $path_to"
  echo "run_time_s $seconds"
} > "$out/summary.txt"
cat "$out/summary.txt"

if [[ $slack == -* ]]; then
  echo "synth.sh: $top misses the clock by ${slack#-} ps" >&2
  exit 1
fi
