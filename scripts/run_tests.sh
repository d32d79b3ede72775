#!/usr/bin/env bash
# runs each named make target as one test and prints the closing count
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-2}
mkdir -p "$build/results"
rm -f "$build"/results/*.pass "$build"/results/*.fail

run_one() {
  name=$1
  build=$2
  log="$build/results/$name.log"
  if timeout "${TEST_TIMEOUT:-3600}" make -s "test-$name" >"$log" 2>&1; then
    touch "$build/results/$name.pass"
  else
    touch "$build/results/$name.fail"
  fi
}
export -f run_one

if [ "$#" -eq 0 ]; then
  echo "no tests named" >&2
  echo "0 passed, 1 failed"
  exit 1
fi
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$build"

known=dv/known_failures.txt
passed=0
failed=0
unexpected=0
for name in "$@"; do
  if [ -e "$build/results/$name.pass" ]; then
    passed=$((passed + 1))
    grep -h '^FIGURE' "$build/results/$name.log" || true
    echo "PASS $name"
  else
    failed=$((failed + 1))
    if grep -qx "$name" "$known" 2>/dev/null; then
      echo "FAIL $name (known issue)"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL $name"
      tail -n 20 "$build/results/$name.log" | sed 's/^/    /'
    fi
  fi
done
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
