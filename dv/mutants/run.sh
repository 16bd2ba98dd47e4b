#!/usr/bin/env bash
# usage: make mutants (sets SIM, BUILD_DIR and JOBS)
# Applies every row of dv/mutants/table.tsv to its own copy of the sources and runs the row's test
# there. A row is killed when the test fails its checks, its assertions or its cycle watchdog. A
# mutant that does not build, or whose line is gone, is an error of the table, not a kill. A row
# that survives passes only when dv/mutants/equiv/ID/ID.eqy proves it equivalent (the block of the
# changed statement, taken out at the unit's sizes) or dv/mutants/waived.list (one line "ID reason")
# waives it. Every test of the table is first run on an unmutated copy, and a row whose test fails
# there is not killed, whatever its mutant does.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
: "${SIM:?SIM is not set, run make mutants}"
read -r sim_exe sim_rest <<< "$SIM"
SIM="$(realpath "$sim_exe") $sim_rest"
out=$(realpath -m "${BUILD_DIR:-build}/mutants")
jobs=${JOBS:-$(nproc)}
time_limit=${TEST_TIMEOUT:-600}
table=dv/mutants/table.tsv
waived=dv/mutants/waived.list
[ -f "$table" ] || { echo "mutants: no table" >&2; exit 2; }
rm -rf "$out"
mkdir -p "$out"

# runs TEST on the sources in DIR/src and writes DIR/result, where survived means the test passed
run_test() {
  local dir=$1 test=$2
  local kind name seed files top dut
  IFS=: read -r kind name seed <<< "$test"
  if [ "$kind" = unit ]; then
    files=dv/unit/$name/files.f
    top=tb_$name
    dut=$name
    set -- +seed="$seed"
  else
    files=dv/top/files.f
    top=tb_top
    dut=crn_switch
    set -- +test="$name" +seed="$seed"
  fi
  # the mutated design must still build, whatever the testbench needs
  grep -E '^(-[vf] )?rtl/' "$dir/src/$files" > "$dir/src/build.f"
  if ! (cd "$dir/src" && slang -q -f build.f --top "$dut" > "$dir/build.log" 2>&1); then
    echo "no-build" > "$dir/result"
    return
  fi
  local status=0
  (cd "$dir/src" && timeout "$time_limit" $SIM -f "$files" --top "$top" --seed "$seed" "$@") \
    > "$dir/sim.log" 2>&1 || status=$?
  # the simulation script exits 3 when the run stopped before simulation, which is no kill
  if [ "$status" = 124 ]; then
    echo "timeout" > "$dir/result"
  elif [ "$status" = 3 ]; then
    echo "no-run" > "$dir/result"
  elif [ "$status" != 0 ] || ! grep -q "TEST PASSED" "$dir/sim.log"; then
    echo "killed" > "$dir/result"
  else
    echo "survived" > "$dir/result"
  fi
}

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$id
  mkdir -p "$dir/src"
  cp -r rtl dv sw "$dir/src/"
  if ! python3 dv/mutants/apply.py "$dir/src/$file" "$line" "$old" "$new"; then
    echo "gone" > "$dir/result"
    return
  fi
  run_test "$dir" "$test"
}

run_base() {
  local test=$1
  local dir=$out/base/${test//:/_}
  mkdir -p "$dir/src"
  cp -r rtl dv sw "$dir/src/"
  run_test "$dir" "$test"
}
export -f run_test run_row run_base
export out time_limit SIM

# unmutated runs
tail -n +2 "$table" | cut -f 7 | sort -u | tr '\n' '\0' | xargs -0 -n 1 -P "$jobs" bash -c 'run_base "$@"' _
base_failed=0
for test in $(tail -n +2 "$table" | cut -f 7 | sort -u); do
  result=$(cat "$out/base/${test//:/_}/result" 2> /dev/null || echo "not-run")
  if [ "$result" != survived ]; then
    echo "$test fails unmutated: $result"
    base_failed=$((base_failed + 1))
  fi
done

tail -n +2 "$table" | while IFS=$'\t' read -r id file line class old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$@"' _

killed=0
equivalent=0
failed=0
while IFS=$'\t' read -r id file line class old new test; do
  result=$(cat "$out/$id/result" 2> /dev/null || echo "not-run")
  waiver=$(awk -v id="$id" '$1 == id {sub(/^[^ ]+ /, ""); print}' "$waived" 2> /dev/null || true)
  if [ "$result" = killed ] && [ "$(cat "$out/base/${test//:/_}/result" 2> /dev/null)" != survived ]; then
    result=test-fails-unmutated
  fi
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    survived)
      proof=dv/mutants/equiv/$id
      if [ -f "$proof/$id.eqy" ] &&
        (cd "$proof" && rm -rf "$out/eqy-$id" && eqy -d "$out/eqy-$id" -f "$id.eqy" > "$out/$id/eqy.log" 2>&1) &&
        grep -q "DONE (PASS" "$out/$id/eqy.log"; then
        echo "$id survived, proved equivalent"
        equivalent=$((equivalent + 1))
      elif [ -n "$waiver" ]; then
        echo "$id survived, waived: $waiver"
      else
        echo "$id survived: $file:$line ($test)"
        failed=$((failed + 1))
      fi
      ;;
    *)
      echo "$id $result: $file:$line ($test)"
      failed=$((failed + 1))
      ;;
  esac
done < <(tail -n +2 "$table")
echo "mutants: $killed killed, $equivalent proved equivalent, $failed not killed, $base_failed tests failing unmutated"
[ "$failed" = 0 ] && [ "$base_failed" = 0 ]
