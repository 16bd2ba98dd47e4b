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
declare -A known_reason
ids=()
notes=()

fail_setup() {
  echo "run_tests: $*" >&2
  exit 2
}

# one run folder with its own script
add_run() {
  local name=$1 files=$2 top=$3 dut=$4 seed=$5
  shift 5
  local id="$name.s$seed"
  local -a sim_args=(-f "$files" --top "$top" --seed "$seed")
  local word
  for word in "$@"; do
    case "$word" in
      random-init)
        sim_args+=(--random-init "$dut")
        id+=".random-init"
        ;;
      +define+*)
        sim_args+=("$word")
        id+=".${word#+define+}"
        ;;
      +test=*) sim_args+=("$word") ;;
      +*)
        sim_args+=("$word")
        id+=".${word#+}"
        ;;
      *) fail_setup "$name: unknown word '$word'" ;;
    esac
  done
  id=${id//[^A-Za-z0-9_.=-]/_}
  [ -z "${run_name[$id]:-}" ] || fail_setup "run $id is listed twice"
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

is_number() {
  [[ $1 =~ ^[0-9]+$ ]]
}

# unit tests, seeds lines: SEED [random-init] [+ARG ..]
for dir in dv/unit/*/; do
  [ -d "$dir" ] || continue
  name=$(basename "$dir")
  [ -f "$dir/files.f" ] || fail_setup "$dir has no files.f"
  [ -f "$dir/tb_$name.sv" ] || fail_setup "$dir has no tb_$name.sv"
  if [ -f "$dir/seeds" ]; then
    lines=$(grep -v -E '^[[:space:]]*(#|$)' "$dir/seeds" || true)
    [ -n "$lines" ] || fail_setup "$dir/seeds lists no seed"
  else
    lines=1
  fi
  while read -r seed words; do
    is_number "$seed" || fail_setup "$dir/seeds: '$seed' is not a seed"
    # shellcheck disable=SC2086
    add_run "$name" "$dir/files.f" "tb_$name" "$name" "$seed" $words
  done <<< "$lines"
done

# top-level tests, lines: NAME SEED [random-init] [+ARG ..]
if [ -f "$top_list" ]; then
  [ -f dv/top/files.f ] || fail_setup "dv/top/files.f is missing"
  while read -r name seed words; do
    is_number "${seed:-}" || fail_setup "$top_list: no seed for '$name'"
    # shellcheck disable=SC2086
    add_run "$name" dv/top/files.f tb_top crn_switch "$seed" "+test=$name" $words
  done < <(grep -v -E '^[[:space:]]*(#|$)' "$top_list" || true)
else
  notes+=("no top-level tests: $top_list does not exist")
fi

# known issues, lines: NAME REASON, where NAME is a test, a unit or a run
if [ -f "$known_list" ]; then
  while read -r name reason; do
    [ -n "$reason" ] || fail_setup "$known_list: '$name' has no reason"
    known_reason[$name]=$reason
  done < <(grep -v -E '^[[:space:]]*(#|$)' "$known_list" || true)
fi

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
