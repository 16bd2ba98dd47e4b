#!/usr/bin/env bash
# usage: verilate.sh build -f LIST --top TOP --out DIR [+define+NAME ..]
#        verilate.sh run --out DIR --seed N [--random-init] [+ARG ..] --dat FILE
# a run fails unless the test exits cleanly, prints TEST PASSED and writes its coverage data.
# a +define+ given to run must match the build's, and is dropped there.
# --random-init gives every variable without an initializer a random start, the testbench's
# too, because Verilator cannot limit it to the device under test as the simulator does.
set -euo pipefail

verilator=${VERILATOR:-verilator}
cc=${CC:-cc}
jobs=${JOBS:-2}

usage() {
  sed -n '2,3s/^# //p' "$0" >&2
  exit 2
}

fail() {
  echo "verilate.sh: $*" >&2
  exit 2
}

# flatten a file list into verilator arguments and c sources
sv_args=()
c_sources=()
read_list() {
  local list=$1 depth=$2 line word
  local -a words
  [ -f "$list" ] || fail "no file list $list"
  [ "$depth" -lt 16 ] || fail "file lists nest too deep at $list"
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r -a words <<< "$line"
    set -- "${words[@]}"
    while [ $# -gt 0 ]; do
      word=$1
      case "$word" in
        -f)
          [ $# -ge 2 ] || fail "$list: -f without a file"
          read_list "$2" $((depth + 1))
          shift 2
          ;;
        -v | -y)
          [ $# -ge 2 ] || fail "$list: $word without a file"
          sv_args+=("$word" "$2")
          shift 2
          ;;
        +incdir+* | +define+* | +libext+*)
          sv_args+=("$word")
          shift
          ;;
        *.sv | *.v | *.svh | *.vh)
          sv_args+=("$word")
          shift
          ;;
        *.c | *.cc | *.cpp)
          c_sources+=("$word")
          shift
          ;;
        *) fail "$list: cannot read '$word'" ;;
      esac
    done
  done < "$list"
}

build() {
  local list="" top="" out=""
  local -a defines=()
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
      --out)
        out=$2
        shift 2
        ;;
      +define+*)
        defines+=("$1")
        shift
        ;;
      *) usage ;;
    esac
  done
  [ -n "$list" ] && [ -n "$top" ] && [ -n "$out" ] || usage
  command -v "$verilator" > /dev/null || fail "$verilator is not on PATH"

  read_list "$list" 0
  local here
  here=$(cd "$(dirname "$0")" && pwd)
  mkdir -p "$out"
  out=$(cd "$out" && pwd)
  rm -rf "$out/obj" "$out/sim" "$out/defines"

  # dpi-c model as c, not c++
  local include source object
  local -a objects=()
  include=$("$verilator" --getenv VERILATOR_ROOT)/include/vltstd
  mkdir -p "$out/obj/dpi"
  for source in "${c_sources[@]}"; do
    [ -f "$source" ] || fail "no source $source"
    object=$out/obj/dpi/$(basename "${source%.*}").o
    "$cc" -O2 -I"$include" -I"$(dirname "$source")" -c "$source" -o "$object"
    objects+=("$object")
  done

  # lint belongs to make lint, so warnings only inform here
  "$verilator" --cc --exe --main --timing --assert \
    --coverage-line --coverage-user \
    --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$top" --Mdir "$out/obj" -o sim -j "$jobs" --quiet \
    --output-groups 0 --output-split-cfuncs 5000 \
    "$here/testbench.vlt" \
    "${defines[@]}" "${sv_args[@]}" "${objects[@]}"

  # Verilator inlines every task that a test calls into the test's coroutine, so the testbench
  # processes hold more code than the switch, and the compiler takes far longer to optimize them
  # than the simulation saves. A file that is mostly coroutines is compiled without optimization.
  local waiting
  waiting=$(cd "$out/obj" && find . -maxdepth 1 -name "V${top}*.cpp" ! -name '*__Slow*' -print0 |
    xargs -0 -r awk -f "$here/coroutines.awk" | sed 's|^\./||; s/\.cpp$/.o/' | tr '\n' ' ')
  make -C "$out/obj" -s -j "$jobs" -f "V$top.mk" -f "$here/coroutines.mk" \
    COROUTINE_OBJS="$waiting" sim

  mv "$out/obj/sim" "$out/sim"
  printf '%s\n' "${defines[@]}" > "$out/defines"
}

run() {
  local out="" seed="" random=0 dat=""
  local -a plusargs=()
  while [ $# -gt 0 ]; do
    case "$1" in
      --out)
        out=$2
        shift 2
        ;;
      --seed)
        seed=$2
        shift 2
        ;;
      --random-init)
        random=1
        shift
        ;;
      --dat)
        dat=$2
        shift 2
        ;;
      +define+*)
        grep -qxF -- "$1" "$out/defines" 2> /dev/null || fail "$1 was not given to the build in $out"
        shift
        ;;
      +*)
        plusargs+=("$1")
        shift
        ;;
      *) usage ;;
    esac
  done
  [ -n "$out" ] && [ -n "$seed" ] && [ -n "$dat" ] || usage
  [[ $seed =~ ^[0-9]+$ ]] || fail "seed '$seed' is not a number"
  [ -x "$out/sim" ] || fail "no build in $out"

  local reset=0
  [ "$random" = 0 ] || reset=2
  mkdir -p "$(dirname "$dat")"
  rm -f "$dat"

  local log status=0
  log=$(mktemp)
  trap 'rm -f "$log"' RETURN
  "$out/sim" "+verilator+seed+$seed" "+verilator+rand+reset+$reset" \
    "+verilator+coverage+file+$dat" "+seed=$seed" "${plusargs[@]}" 2>&1 | tee "$log" ||
    status=${PIPESTATUS[0]}

  if [ "$status" != 0 ]; then
    echo "verilate.sh: run failed with exit $status" >&2
    return 1
  fi
  if ! grep -q "TEST PASSED" "$log"; then
    echo "verilate.sh: run printed no TEST PASSED line" >&2
    return 1
  fi
  if [ ! -s "$dat" ]; then
    echo "verilate.sh: run wrote no coverage data" >&2
    return 1
  fi
}

[ $# -gt 0 ] || usage
command=$1
shift
case "$command" in
  build) build "$@" ;;
  run) run "$@" ;;
  *) usage ;;
esac
