#!/usr/bin/env bash
# the CI checks as jobs of one make, within JOBS slots
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/ci"

# one stage, with its output in a file and one line for its times and status
if [ "${1:-}" = "--stage" ]; then
  name=$2
  shift 2
  TIMEFORMAT='%R %U %S'
  { time "$@" >"$build/ci/$name.out" 2>&1; } 2>"$build/ci/$name.time"
  status=$?
  tail -n 1 "$build/ci/$name.time" | awk -v name="$name" -v status="$status" \
    '{ printf "STAGE %s %.0f s, cpu %.0f s, status %d\n", name, $1, $2 + $3, status }' \
    | tee "$build/ci/$name.stage"
  exit "$status"
fi

# the tests run once, on instrumented simulators, and the coverage stage merges their data;
# every make of the run sees the same setting, so no simulator is rebuilt between stages
export COVERAGE=1

start=$(date +%s)
stages="test elab-full mutants lint elab-reduced formal coverage"
for name in $stages; do
  rm -f "$build/ci/$name.stage"
done
make -s -k -j "$jobs" BUILD="$build" ci-stages
status=$?

for name in $stages; do
  if ! grep -q 'status 0$' "$build/ci/$name.stage" 2>/dev/null; then
    status=1
    echo "$name failed"
    [ "$name" = test ] || tail -n 20 "$build/ci/$name.out" 2>/dev/null | sed 's/^/    /'
  fi
done
# every stage's wall and cpu time again, in start order
for name in $stages; do
  cat "$build/ci/$name.stage" 2>/dev/null || echo "STAGE $name did not report, status 1"
done
grep -h '^formal ' "$build/ci/formal.out" 2>/dev/null
grep -h '^mutant' "$build/ci/mutants.out" 2>/dev/null
grep -v '^cover ' "$build/ci/coverage.out" 2>/dev/null
# every simulator build of the test stage, longest first
for log in "$build"/*.build.log; do
  grep -h 'Walltime' "$log" 2>/dev/null | tail -n 1 \
    | sed "s|^.*Walltime \([0-9.]*\) s (\([^)]*\)).*|build $(basename "$log" .build.log): \1 s (\2)|"
done | sort -t ' ' -k 3 -g -r
grep -v -E '^[0-9]+ passed, [0-9]+ failed' "$build/ci/test.out" 2>/dev/null

# cpu time of every process the run waited for
cpu=$(times | tail -n 1 | awk '{ split($1, u, "m"); split($2, s, "m"); printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }')
echo "STAGE total $(( $(date +%s) - start )) s, cpu $cpu s"

# the runner's count closes the output
count=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/ci/test.out" 2>/dev/null | tail -n 1)
echo "${count:-0 passed, 1 failed}"
exit "$status"
