#!/usr/bin/env bash
# Simulator wrapper: compiles and runs one test with the team simulator
#
#   tools/sim.sh --build DIR --top TOP [--seed N] [--random-init MODULE] [-G NAME=VALUE]...
#                [-f LIST]... [FILE]... [+PLUSARG]...
#
# Exits non-zero on a failed assertion, an $error or a compile error.
set -euo pipefail

build=""
top=""
seed=1
random_module=""
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    --build) build="$2"; shift 2 ;;
    --top) top="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --random-init) random_module="$2"; shift 2 ;;
    *) args+=("$1"); shift ;;
  esac
done

if [ -z "$build" ] || [ -z "$top" ]; then
  echo "sim.sh: --build and --top are required" >&2
  exit 2
fi
if ! command -v poppy >/dev/null 2>&1; then
  echo "sim.sh: the simulator (poppy) is not installed" >&2
  exit 2
fi
mkdir -p "$build"

extra=()
# Every register of MODULE that reset does not set starts from a value drawn
# from the seed
if [ -n "$random_module" ]; then
  extra+=("--two-state=random:$seed" --two-state-module "$random_module")
fi

# Stop after a few errors, because a stuck head repeats its assertion every cycle
exec poppy sim --cache "$build/cache" --top "$top" --seed "$seed" --stop-after-errors 20 \
  "${extra[@]}" "${args[@]}"
