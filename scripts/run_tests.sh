#!/usr/bin/env bash
# runs each named make target as one test and prints the closing count
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
jobs=${JOBS:-2}
mkdir -p "$build/results"
rm -f "$build"/results/*.pass "$build"/results/*.fail "$build"/results/*.known

if [ "$#" -eq 0 ]; then
  echo "no tests named" >&2
  echo "0 passed, 1 failed"
  exit 1
fi

# Lines of a test's log that report a failure. A failed check, a bound
# assertion, $error and $fatal, a nonzero error count, a time-out and a
# process killed under make all print one of these.
FAILURE='FAIL|%Error|%Fatal|\<(error|Error|ERROR|fatal|Fatal)\>|\<[1-9][0-9]* (errors?|failed|failures)\>'
FAILURE+='|\<(failed|errors?) [1-9]|checks failed|too many failures|mismatch|timed out|time-out'
FAILURE+='|timeout with|watchdog|Assertion|Traceback|\*\*\*'

# Lines that every failed run prints after its first failure, which are not
# failures of their own. The top-level testbench prints every failed check,
# so its closing count adds nothing.
CLOSING='^%Error: [^ ]+:[0-9]+: Verilog \$stop$|^Aborting\.\.\.$'
CLOSING+='|^make(\[[0-9]+\])?: \*\*\* \[[^]]*\] Error [0-9]+$'
CLOSING+='|: test [a-z0-9_]+ FAILED$|^test [a-z0-9_]+: [0-9]+ checks passed, [0-9]+ failed, [0-9]+ cycles$'

# Each line of the list names a test and, after white space, a message that
# the test is known to fail with. A line without a message cannot be checked,
# so it fails the run and excuses nothing.
known=dv/known_failures.txt
broken=0
number=0
if [ -e "$known" ]; then
  while IFS= read -r line || [ -n "$line" ]; do
    number=$((number + 1))
    line=${line%$'\r'}
    [ -z "${line//[[:space:]]/}" ] && continue
    read -r name message <<<"$line"
    if [ -z "$message" ]; then
      echo "$known:$number: $name has no failure message"
      broken=$((broken + 1))
      continue
    fi
    printf '%s\n' "$message" >>"$build/results/$name.known"
  done <"$known"
fi

# under a calling make the tests take their job slots from its budget
parallel=(-j "$jobs")
case " ${MAKEFLAGS:-} " in
  *jobserver-auth=*) parallel=() ;;
esac
make -s -k "${parallel[@]}" BUILD="$build" "${@/#/result-}"

# A failure is excused only when every listed message of the test is in its
# log and every failure line holds one of them. Otherwise reasons says why.
excused() {
  local log=$1 listed=$2 message
  reasons=$(grep -a -E "$FAILURE" "$log" | grep -a -v -E "$CLOSING" | grep -a -v -F -f "$listed" \
    | head -n 10 | sed 's/^/    not listed: /')
  while IFS= read -r message; do
    if ! grep -a -q -F -e "$message" "$log"; then
      reasons+=$'\n'"    listed message not seen: $message"
    fi
  done <"$listed"
  reasons=$(printf '%s\n' "$reasons" | grep -v '^$')
  [ -z "$reasons" ]
}

passed=0
failed=0
unexpected=0
for name in "$@"; do
  log=$build/results/$name.log
  listed=$build/results/$name.known
  if [ -e "$build/results/$name.pass" ]; then
    passed=$((passed + 1))
    grep -h '^FIGURE' "$log" || true
    note=""
    [ -e "$listed" ] && note=", still listed in $known"
    echo "PASS $name $(cat "$build/results/$name.pass") s$note"
    continue
  fi
  failed=$((failed + 1))
  wall=$(cat "$build/results/$name.fail" 2>/dev/null || echo 0)
  if [ -e "$listed" ] && excused "$log" "$listed"; then
    echo "FAIL $name $wall s (known issue)"
    sed 's/^/    /' "$listed"
    continue
  fi
  unexpected=$((unexpected + 1))
  echo "FAIL $name $wall s"
  if [ -e "$listed" ]; then
    echo "$reasons"
  fi
  tail -n 20 "$log" | sed 's/^/    /'
done
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ] && [ "$broken" -eq 0 ]
