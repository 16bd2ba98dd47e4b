#!/usr/bin/env bash
# usage: sim.sh -f LIST --top TOP [--seed N] [--random-init MODULE] [+ARG..]
set -euo pipefail

sim=${SIM_EXE:-poppy}
list=""
top=""
seed=1
random_module=""
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    -f)
      list=$2
      shift 2
      ;;
    --top)
      top=$2
      shift 2
      ;;
    --seed)
      seed=$2
      shift 2
      ;;
    --random-init)
      random_module=$2
      shift 2
      ;;
    *)
      args+=("$1")
      shift
      ;;
  esac
done
if [ -z "$list" ] || [ -z "$top" ]; then
  echo "usage: sim.sh -f LIST --top TOP [--seed N] [--random-init MODULE] [+ARG..]" >&2
  exit 2
fi

cmd=("$sim" sim -f "$list" --top "$top" --seed "$seed")

# every instance of the module starts from a random two-state value
if [ -n "$random_module" ]; then
  cmd+=("--two-state=random:$seed" --two-state-module "$random_module")
fi

# exit 3 when the run failed before simulation started: the simulator stamps every message of a
# running simulation with "Time:", and a compile error has none
log=$(mktemp)
trap 'rm -f "$log"' EXIT
status=0
# shellcheck disable=SC2086
"${cmd[@]}" ${SIM_FLAGS:-} "${args[@]}" 2>&1 | tee "$log" || status=${PIPESTATUS[0]}
if [ "$status" != 0 ] && ! grep -q "Time: " "$log"; then
  exit 3
fi
exit "$status"
