# shellcheck shell=bash
# Sourced by the test and coverage runners from the repository root. The runner defines
# fail_setup MESSAGE, which stops it, and add_run NAME FILES TOP DUT SEED [WORD..], which takes one
# run and calls parse_run for its id.

declare -A listed_run
declare -A known_reason
run_id=""
run_words=()

is_number() {
  [[ $1 =~ ^[0-9]+$ ]]
}

# run id from the test name, seed and words, and the words in their order
parse_run() {
  local name=$1 seed=$2 word
  shift 2
  run_id="$name.s$seed"
  run_words=()
  for word in "$@"; do
    case "$word" in
      random-init) run_id+=".random-init" ;;
      +define+*) run_id+=".${word#+define+}" ;;
      +test=*) ;;
      +*) run_id+=".${word#+}" ;;
      *) fail_setup "$name: unknown word '$word'" ;;
    esac
    run_words+=("$word")
  done
  run_id=${run_id//[^A-Za-z0-9_.=-]/_}
  [ -z "${listed_run[$run_id]:-}" ] || fail_setup "run $run_id is listed twice"
  listed_run[$run_id]=1
}

# unit tests, seeds lines: SEED [random-init] [+ARG ..]
list_unit_runs() {
  local dir name lines seed words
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
}

# top-level tests, lines: NAME SEED [random-init] [+ARG ..]
list_top_runs() {
  local list=$1 name seed words
  [ -f dv/top/files.f ] || fail_setup "dv/top/files.f is missing"
  while read -r name seed words; do
    is_number "${seed:-}" || fail_setup "$list: no seed for '$name'"
    # shellcheck disable=SC2086
    add_run "$name" dv/top/files.f tb_top crn_switch "$seed" "+test=$name" $words
  done < <(grep -v -E '^[[:space:]]*(#|$)' "$list" || true)
}

# known issues, lines: NAME REASON, where NAME is a test, a unit or a run
read_known_issues() {
  local list=$1 name reason
  [ -f "$list" ] || return 0
  while read -r name reason; do
    [ -n "$reason" ] || fail_setup "$list: '$name' has no reason"
    known_reason[$name]=$reason
  done < <(grep -v -E '^[[:space:]]*(#|$)' "$list" || true)
}
