#!/usr/bin/env bash
# runs each named make target as one test and prints the closing count
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-2}
mkdir -p "$build/results"
rm -f "$build"/results/*.pass "$build"/results/*.fail

if [ "$#" -eq 0 ]; then
  echo "no tests named" >&2
  echo "0 passed, 1 failed"
  exit 1
fi

# under a calling make the tests take their job slots from its budget
parallel=(-j "$jobs")
case " ${MAKEFLAGS:-} " in
  *jobserver-auth=*) parallel=() ;;
esac
make -s -k "${parallel[@]}" BUILD="$build" "${@/#/result-}"

known=dv/known_failures.txt
passed=0
failed=0
unexpected=0
for name in "$@"; do
  if [ -e "$build/results/$name.pass" ]; then
    passed=$((passed + 1))
    grep -h '^FIGURE' "$build/results/$name.log" || true
    echo "PASS $name $(cat "$build/results/$name.pass") s"
    continue
  fi
  failed=$((failed + 1))
  wall=$(cat "$build/results/$name.fail" 2>/dev/null || echo 0)
  if grep -qx "$name" "$known" 2>/dev/null; then
    echo "FAIL $name $wall s (known issue)"
  else
    unexpected=$((unexpected + 1))
    echo "FAIL $name $wall s"
    tail -n 20 "$build/results/$name.log" | sed 's/^/    /'
  fi
done
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
