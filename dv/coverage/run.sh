#!/usr/bin/env bash
# usage: make coverage, which sets BUILD_DIR and JOBS
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

build_dir=${BUILD_DIR:-build}
out=$build_dir/coverage
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-4}
time_limit=${TEST_TIMEOUT:-2400}
verilate=${VERILATE:-dv/coverage/verilate.sh}
# RUNS=REGEX keeps the runs whose name matches, for a run by hand, which never passes
only=${RUNS:-}
skipped=0
known_list=dv/known_issues.list
top_list=dv/top/tests.list
start=$(date +%s)

fail_setup() {
  echo "coverage: $*" >&2
  exit 2
}

# shellcheck source=dv/test_lists.sh
. dv/test_lists.sh

command -v verilator_coverage > /dev/null || fail_setup "verilator_coverage is not on PATH"
command -v python3 > /dev/null || fail_setup "python3 is not on PATH"
[ -x "$verilate" ] || fail_setup "$verilate is missing"

# REUSE_BUILDS=1 keeps the builds of an earlier run whose sources have not changed since
if [ "${REUSE_BUILDS:-0}" = 1 ]; then
  rm -rf "$out/dat" "$out/runs" "$out/annotated"
else
  rm -rf "$out"
fi
mkdir -p "$out/dat" "$out/runs"

declare -A build_of
declare -A run_name
builds=()
ids=()

# one build per testbench and set of defines
add_build() {
  local files=$1 top=$2
  shift 2
  local key="$top" word
  for word in "$@"; do key+=".${word#+define+}"; done
  if [ -z "${build_of[$key]:-}" ]; then
    build_of[$key]=$out/build/$key
    builds+=("$key")
    {
      printf 'cd %q\n' "$root"
      if [ "${REUSE_BUILDS:-0}" = 1 ]; then
        printf '[ "$(cat %q 2>/dev/null)" = 0 ] && [ -x %q ] && exit 0\n' "$out/build/$key.exit" \
          "$out/build/$key/sim"
      fi
      printf '%q ' "$verilate" build -f "$files" --top "$top" --out "$out/build/$key" "$@"
      printf '> %q 2>&1\n' "$out/build/$key.log"
      printf 'echo $? > %q\n' "$out/build/$key.exit"
    } > "$out/build.$key.sh"
  fi
  build_key=$key
}

# one run folder with its own script, named as make test names it
add_run() {
  # the module under test ($4) is not passed on
  local name=$1 files=$2 top=$3 seed=$5
  shift 5
  parse_run "$name" "$seed" "$@"
  local id=$run_id word
  local -a defines=() run_args=()
  for word in "${run_words[@]}"; do
    case "$word" in
      random-init) run_args+=(--random-init) ;;
      +define+*) defines+=("$word") ;;
      *) run_args+=("$word") ;;
    esac
  done
  if [ -n "$only" ] && ! [[ $id =~ $only ]]; then
    skipped=$((skipped + 1))
    return
  fi
  add_build "$files" "$top" "${defines[@]}"
  run_name[$id]=$name
  ids+=("$id")
  local dir=$out/runs/$id
  mkdir -p "$dir"
  {
    printf 'cd %q\n' "$root"
    printf 'if [ "$(cat %q 2>/dev/null)" != 0 ]; then echo build > %q; exit 0; fi\n' \
      "$out/build/$build_key.exit" "$dir/exit"
    printf 'timeout %q %q run --out %q --seed %q' "$time_limit" "$verilate" "$out/build/$build_key" "$seed"
    local -a words=("${run_args[@]}" "${defines[@]}")
    [ "${#words[@]}" -eq 0 ] || printf ' %q' "${words[@]}"
    printf ' --dat %q > %q 2>&1\n' "$out/dat/$id.dat" "$dir/sim.log"
    printf 'echo $? > %q\n' "$dir/exit"
  } > "$dir/run.sh"
}

list_unit_runs
[ -f "$top_list" ] || fail_setup "$top_list is missing"
list_top_runs "$top_list"
read_known_issues "$known_list"

# the top level first, since its build takes longest
mkdir -p "$out/build"
build_order=()
for key in "${builds[@]}"; do [[ $key == tb_top* ]] && build_order+=("$key"); done
for key in "${builds[@]}"; do [[ $key == tb_top* ]] || build_order+=("$key"); done
build_slots=$(((jobs + build_jobs - 1) / build_jobs))
echo "coverage: ${#builds[@]} builds, ${#ids[@]} runs on $jobs jobs, output in $out"
printf '%s\n' "${build_order[@]}" |
  JOBS=$build_jobs xargs -P "$build_slots" -I{} bash "$out/build.{}.sh" || true
for key in "${builds[@]}"; do
  if [ "$(cat "$out/build/$key.exit" 2> /dev/null)" != 0 ]; then
    echo "FAIL  build $key ($out/build/$key.log)"
  fi
done
echo "coverage: builds done in $(($(date +%s) - start)) s"

# the top-level runs first, since they take longest
top_runs=()
unit_runs=()
for id in "${ids[@]}"; do
  if [ -d "dv/unit/${run_name[$id]}" ]; then unit_runs+=("$id"); else top_runs+=("$id"); fi
done
run_order=("${top_runs[@]}" "${unit_runs[@]}")
printf '%s\n' "${run_order[@]}" | xargs -P "$jobs" -I{} bash "$out/runs/{}/run.sh" || true

passed=0
failed=0
known_failed=()
dats=()
for id in "${ids[@]}"; do
  name=${run_name[$id]}
  dir=$out/runs/$id
  status=$(cat "$dir/exit" 2> /dev/null || echo missing)
  # verilator.RUN or verilator.TEST names a run that fails under Verilator alone, which make test
  # still runs as usual
  reason=${known_reason[verilator.$id]:-${known_reason[verilator.$name]:-}}
  reason=${reason:-${known_reason[$id]:-${known_reason[$name]:-}}}
  if [ "$status" = 0 ] && grep -q "TEST PASSED" "$dir/sim.log" && [ -s "$out/dat/$id.dat" ]; then
    passed=$((passed + 1))
    dats+=("$out/dat/$id.dat")
    if [ -n "$reason" ]; then
      echo "PASS  $id (listed as a known issue: $reason)"
    else
      echo "PASS  $id"
    fi
    continue
  fi
  case "$status" in
    0) why="no TEST PASSED line or no coverage data" ;;
    build) why="its build failed" ;;
    124) why="timed out after ${time_limit}s" ;;
    *) why="exit $status" ;;
  esac
  # a failed run's data still counts, so that a known issue does not hide the rest of its coverage
  [ -s "$out/dat/$id.dat" ] && dats+=("$out/dat/$id.dat")
  if [ -n "$reason" ]; then
    echo "KNOWN $id ($why; $reason)"
    known_failed+=("$id")
  else
    echo "FAIL  $id ($why; $dir/sim.log)"
    failed=$((failed + 1))
  fi
done
echo "coverage: runs done in $(($(date +%s) - start)) s, $passed passed, $failed failed"

status=0
[ "$failed" -eq 0 ] || status=1
if [ "${#dats[@]}" -eq 0 ]; then
  echo "FAIL  no coverage data to merge"
  exit 1
fi
if ! verilator_coverage --write "$out/merged.dat" "${dats[@]}" > "$out/merge.log" 2>&1; then
  echo "FAIL  verilator_coverage could not merge the data ($out/merge.log)"
  exit 1
fi
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" > /dev/null 2>&1 || true
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > /dev/null 2>&1 || true

python3 dv/coverage/report.py --data "$out/merged.dat" --exclusions dv/coverage/exclusions.list \
  --points dv/coverage/cover_points.list --known "$known_list" --holes "$out/holes.txt" || status=1

if [ "$skipped" -gt 0 ]; then
  echo "FAIL  partial run: RUNS left out $skipped runs, so these figures are not the target's"
  status=1
fi
echo "coverage: finished in $(($(date +%s) - start)) s"
exit "$status"
