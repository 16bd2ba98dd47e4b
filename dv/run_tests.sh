#!/usr/bin/env bash
# usage: make test, which sets SIM, BUILD_DIR and JOBS
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

: "${SIM:?SIM is not set, run the tests with make test}"
build_dir=${BUILD_DIR:-build}
out=$build_dir/test
jobs=${JOBS:-$(nproc)}
time_limit=${TEST_TIMEOUT:-600}
known_list=dv/known_issues.list
top_list=dv/top/tests.list

rm -rf "$out"
mkdir -p "$out"

declare -A run_name
ids=()
notes=()

fail_setup() {
  echo "run_tests: $*" >&2
  exit 2
}

# shellcheck source=dv/test_lists.sh
. dv/test_lists.sh

# one run folder with its own script
add_run() {
  local name=$1 files=$2 top=$3 dut=$4 seed=$5
  shift 5
  parse_run "$name" "$seed" "$@"
  local id=$run_id
  local -a sim_args=(-f "$files" --top "$top" --seed "$seed")
  local word
  for word in "${run_words[@]}"; do
    if [ "$word" = random-init ]; then
      sim_args+=(--random-init "$dut")
    else
      sim_args+=("$word")
    fi
  done
  run_name[$id]=$name
  ids+=("$id")

  local dir=$out/$id
  mkdir -p "$dir"
  {
    printf 'cd %q\n' "$root"
    printf 'timeout %q' "$time_limit"
    printf ' %s' $SIM
    printf ' %q' "${sim_args[@]}" "+seed=$seed"
    printf ' > %q 2>&1\n' "$dir/sim.log"
    printf 'echo $? > %q\n' "$dir/exit"
  } > "$dir/run.sh"
}

list_unit_runs
if [ -f "$top_list" ]; then
  list_top_runs "$top_list"
else
  notes+=("no top-level tests: $top_list does not exist")
fi
read_known_issues "$known_list"

[ "${#ids[@]}" -gt 0 ] || fail_setup "no tests found"

echo "running ${#ids[@]} tests on $jobs jobs, logs in $out"
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash "$out/{}/run.sh" || true

passed=0
failed=0
known_failed=()
failed_ids=()
for id in "${ids[@]}"; do
  name=${run_name[$id]}
  dir=$out/$id
  status=$(cat "$dir/exit" 2>/dev/null || echo missing)
  reason=${known_reason[$id]:-${known_reason[$name]:-}}
  if [ "$status" = 0 ] && grep -q "TEST PASSED" "$dir/sim.log"; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      echo "PASS  $id (listed as a known issue: $reason)"
      notes+=("$id passes but is listed as a known issue")
    else
      echo "PASS  $id"
    fi
  else
    case "$status" in
      0) why="no TEST PASSED line" ;;
      124) why="timed out after ${time_limit}s" ;;
      *) why="exit $status" ;;
    esac
    if [ -n "$reason" ]; then
      echo "KNOWN $id ($why; $reason)"
      known_failed+=("$id")
    else
      echo "FAIL  $id ($why; $dir/sim.log)"
      failed=$((failed + 1))
      failed_ids+=("$id")
    fi
  fi
done

for note in "${notes[@]}"; do
  echo "note: $note"
done
echo "$passed passed, $failed failed"
if [ "${#known_failed[@]}" -gt 0 ]; then
  echo "${#known_failed[@]} known failures: ${known_failed[*]}"
fi

[ "$failed" -eq 0 ]
