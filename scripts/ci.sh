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
  du -sk "$build" 2>/dev/null | cut -f 1 >>"$build/ci/disk"
  note=""
  if [ "$status" -gt 128 ]; then
    note=", killed by signal $(kill -l $((status - 128)) 2>/dev/null || echo $((status - 128)))"
  fi
  if [ "$status" -ne 0 ]; then
    note="$note, $(df -Pm "$build" | awk 'NR == 2 { print $4 }') MB free"
  fi
  # the line goes to the console even where the disk is too full to keep it
  times=$(tail -n 1 "$build/ci/$name.time" 2>/dev/null)
  echo "${times:-0 0 0}" | awk -v name="$name" -v status="$status" -v note="$note" \
    '{ printf "STAGE %s %.0f s, cpu %.0f s, status %d%s\n", name, $1, $2 + $3, status, note }' \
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

# disk use of the build folder, sampled during the run and at the end of every stage
rm -f "$build/ci/disk"
while sleep 30; do
  du -sk "$build" 2>/dev/null | cut -f 1 >>"$build/ci/disk"
done >/dev/null 2>&1 &
sampler=$!

make -s -k -j "$jobs" BUILD="$build" ci-stages
status=$?
kill "$sampler"
du -sk "$build" 2>/dev/null | cut -f 1 >>"$build/ci/disk"

# lines that tell why a process died
DEATH='No space left|Disk quota|Killed|Terminated|Cannot allocate|out of memory|Segmentation fault|core dumped|Traceback'

for name in $stages; do
  if ! grep -q 'status 0$' "$build/ci/$name.stage" 2>/dev/null; then
    status=1
    echo "$name failed"
    if [ ! -s "$build/ci/$name.out" ]; then
      echo "    the stage left no output"
    elif [ "$name" != test ]; then
      tail -n 20 "$build/ci/$name.out" | sed 's/^/    /'
    fi
    grep -h -E "$DEATH" "$build/ci/$name.out" 2>/dev/null | sort -u | head -n 10 | sed 's/^/    /'
  fi
done
# every stage's wall and cpu time again, in start order
for name in $stages; do
  cat "$build/ci/$name.stage" 2>/dev/null || echo "STAGE $name did not report, status 1"
done
grep -h '^formal ' "$build/ci/formal.out" 2>/dev/null
grep -h '^mutant' "$build/ci/mutants.out" 2>/dev/null
grep -v '^cover ' "$build/ci/coverage.out" 2>/dev/null
# every simulator build of the test stage, longest first; the top-level
# simulators are compiled after Verilator ends, and their log has a line of its own for it
for log in "$build"/*.build.log; do
  awk -v name="$(basename "$log" .build.log)" '
    /^- Verilator: Walltime / { wall = $4; detail = $0; sub(/^[^(]*[(]/, "", detail); sub(/[)].*$/, "", detail) }
    /^- C[+][+] build: Walltime / { compile = $5 }
    END {
      if (wall == "") exit
      if (compile != "") { sub(/bld=[0-9.]*/, "bld=" compile, detail); wall += compile }
      printf "build %s: %.3f s (%s)\n", name, wall, detail
    }' "$log" 2>/dev/null
done | sort -t ' ' -k 3 -g -r
grep -v -E '^[0-9]+ passed, [0-9]+ failed' "$build/ci/test.out" 2>/dev/null

# cpu time of every process the run waited for
cpu=$(times | tail -n 1 | awk '{ split($1, u, "m"); split($2, s, "m"); printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }')
echo "STAGE total $(( $(date +%s) - start )) s, cpu $cpu s"

# build folder and free space, in MB
sort -n "$build/ci/disk" 2>/dev/null | tail -n 1 | awk '{ printf "disk: build folder peak %.0f MB\n", $1 / 1024 }'
echo "disk: build folder at the end $(du -sm "$build" 2>/dev/null | cut -f 1) MB, $(df -Pm "$build" | awk 'NR == 2 { print $4 }') MB free"
cache=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}
if [ -d "$cache" ] && command -v ccache >/dev/null; then
  CCACHE_DIR=$cache ccache -s 2>/dev/null | grep -E '^ *(Hits|Cache size)' | head -n 2 | sed 's/^ */ccache: /'
fi

# the runner's count closes the output
count=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/ci/test.out" 2>/dev/null | tail -n 1)
if [ -z "$count" ]; then
  echo "test: the runner wrote no count line"
  status=1
fi
echo "${count:-0 passed, 1 failed}"
exit "$status"
