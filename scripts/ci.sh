#!/usr/bin/env bash
# the CI checks with each stage's wall time; the full-size elaboration runs
# beside the others, and the test count is printed last
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build"
start=$(date +%s)

stage() {
  local name=$1
  shift
  local begin
  begin=$(date +%s)
  "$@"
  local result=$?
  echo "STAGE $name $(( $(date +%s) - begin )) s, status $result"
  return "$result"
}

(stage elab-full make -s elab-full >"$build/elab-full.out" 2>&1) &
elab_pid=$!

# the top-level simulators take longest to build, so they start at once and
# the tests that need them wait on the same lock
for size in full reduced; do
  (stage "build-top-$size" flock "$build/top_$size.lock" make -s "$build/top_$size/sim" \
    >"$build/build-top-$size.out" 2>&1) &
done

status=0
stage lint make lint || status=1
stage elab-reduced make elab-reduced || status=1
stage formal make formal || status=1
stage mutants make mutants || status=1

wait "$elab_pid"
elab_status=$?
tail -n 5 "$build/elab-full.out"
if [ "$elab_status" -ne 0 ]; then
  echo "elab-full failed"
  status=1
fi

stage test make -s test 2>&1 | tee "$build/test.out"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1
grep -h '^STAGE' "$build"/build-top-*.out
echo "STAGE total $(( $(date +%s) - start )) s"

# the runner's count closes the output
grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/test.out" | tail -n 1
exit "$status"
