#!/bin/sh
# run every proof under formal/, one line each; any result but a pass fails the run
# usage: formal/run.sh BUILD_DIR
set -u
build=$(realpath -m "${1:-build}/formal")
mkdir -p "$build"
status=0
count=0

for sby_file in formal/*/*.sby; do
  dir=$(dirname "$sby_file")
  name=$(basename "$sby_file" .sby)
  tasks=$(cd "$dir" && sby --dumptasks "$name.sby")
  [ -n "$tasks" ] || tasks=-
  for task in $tasks; do
    if [ "$task" = - ]; then proof=$name; task=; else proof=${name}_$task; fi
    config=$(cd "$dir" && sby --dumpcfg "$name.sby" $task)
    mode=$(printf '%s\n' "$config" | awk '$1 == "mode" { print $2 }')
    depth=$(printf '%s\n' "$config" | awk '$1 == "depth" { print $2 }')
    engine=$(printf '%s\n' "$config" | sed -n '/^\[engines\]/{n;p;}')
    start=$(date +%s)
    (cd "$dir" && sby -f -d "$build/$proof" "$name.sby" $task > "$build/$proof.log" 2>&1)
    seconds=$(( $(date +%s) - start ))
    result=$(cut -d' ' -f1 "$build/$proof/status" 2>/dev/null)
    [ -n "$result" ] || result=ERROR
    case $mode in
      prove) extent="unbounded" ;;
      bmc) extent="bounded, depth ${depth:-20}" ;;
      *) extent="mode $mode" ;;
    esac
    printf '%-5s %-28s %s (%s), %s, %d s\n' "$result" "$proof" "$mode" "$engine" "$extent" "$seconds"
    [ "$result" = PASS ] || status=1
    count=$((count + 1))
  done
done

if [ $count = 0 ]; then
  echo "formal: no proof found"
  exit 1
fi
if [ $status != 0 ]; then echo "formal: FAILED"; else echo "formal: all $count proofs pass"; fi
exit $status
