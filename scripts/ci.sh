#!/usr/bin/env bash
# the CI checks: the full-size elaboration runs beside the others, and the
# test count is printed last
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build"

make -s elab-full >"$build/elab-full.out" 2>&1 &
elab_pid=$!

status=0
make lint || status=1
make elab-reduced || status=1
make mutants || status=1

wait "$elab_pid"
elab_status=$?
tail -n 5 "$build/elab-full.out"
if [ "$elab_status" -ne 0 ]; then
  echo "elab-full failed"
  status=1
fi

make -s test || status=1
exit "$status"
