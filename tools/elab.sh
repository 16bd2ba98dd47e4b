#!/usr/bin/env bash
# usage: elab.sh --top TOP [--macro FILE..] [+define+NAME..] SOURCES | -f LIST
set -euo pipefail

syn=${SYN_EXE:-gatesyn}
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    --macro)
      # a macro model stands for the macro's pins only
      args+=(--ours "$2" --blackbox "$(basename "$2" .sv)")
      shift 2
      ;;
    *)
      args+=("$1")
      shift
      ;;
  esac
done

exec "$syn" lint --rules chip --no-latches "${args[@]}"
