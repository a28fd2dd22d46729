#!/usr/bin/env bash
# Top-level tests of a test list, run in parallel
set -u
bin="$1"
list="$2"
logdir="$3"
jobs="${JOBS:-$(nproc)}"
times="$(dirname "$0")/tests/durations.txt"
durations="${DURATIONS:-$times}"
mkdir -p "$logdir"

# A test may take four times its seconds in dv/tests/durations.txt, and at
# least 300 s. Those seconds come from an 8-core machine, so the limit grows by
# 8 / nproc on a smaller one. TEST_LIMIT sets one limit for every test. The
# limits come from the recorded seconds even when DURATIONS turns the ordering
# off.
scale=$(awk -v cores="$(nproc)" 'BEGIN { print (cores < 8 ? 8 / cores : 1) }')

run_one() {
  local begin tenths rc elapsed
  rm -f "$logdir/$1-$2.timeout"
  begin=$(date +%s%N)
  timeout -k 30 "$3" "$bin" --test "$1" --seed "$2" +verilator+rand+reset+2 >"$logdir/$1-$2.log" 2>&1
  rc=$?
  echo $rc >"$logdir/$1-$2.rc"
  tenths=$((($(date +%s%N) - begin) / 100000000))
  elapsed=$((tenths / 10))
  echo "$1 $2 $elapsed.$((tenths % 10))" >"$logdir/$1-$2.time"
  # timeout gives 124, or 137 once it has to kill
  if { [ $rc -eq 124 ] || [ $rc -eq 137 ]; } && [ "$elapsed" -ge "$3" ]; then
    echo "$3" >"$logdir/$1-$2.timeout"
  fi
}
export -f run_one
export bin logdir

# Longest first, by the seconds of an earlier run, so that no long test starts
# last. A test without a recorded time goes first and the rest keep list order.
grep -v '^#' "$list" | awk 'NF {print $1, $2}' |
  awk -v file="$durations" -v limits="$times" -v scale="$scale" -v fixed="${TEST_LIMIT:-}" '
    BEGIN {
      while ((getline line < file) > 0) { split(line, f, " "); if (f[1] !~ /^#/) seconds[f[1] " " f[2]] = f[3] }
      while ((getline line < limits) > 0) { split(line, f, " "); if (f[1] !~ /^#/) measured[f[1] " " f[2]] = f[3] }
    }
    {
      key = $1 " " $2
      limit = 4 * (key in measured ? measured[key] : 0)
      if (limit < 300) limit = 300
      limit = fixed != "" ? fixed : int(limit * scale + 0.5)
      print (key in seconds ? seconds[key] : 1e9), NR, key, limit
    }' |
  sort -k1,1gr -k2,2n | cut -d' ' -f3- |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one || true

# verdicts, from lines of "name seed [xfail]"
passed=0
failed=0
known=0
: >"$logdir/durations.txt"
while read -r name seed flag; do
  case "$name" in
    "" | \#*) continue ;;
  esac
  case "$seed" in
    "" | *[!0-9]*)
      failed=$((failed + 1))
      echo "FAIL unparsed line in $list: $name $seed"
      continue
      ;;
  esac
  log="$logdir/$name-$seed.log"
  rc=$(cat "$logdir/$name-$seed.rc" 2>/dev/null || echo 1)
  cat "$logdir/$name-$seed.time" >>"$logdir/durations.txt" 2>/dev/null
  grep "^METRIC\|^INFO catch-up" "$log" 2>/dev/null
  if [ -f "$logdir/$name-$seed.timeout" ]; then
    reason="wall-clock limit $(cat "$logdir/$name-$seed.timeout") s"
  elif [ "$rc" = 0 ] && grep -q "^PASS $name " "$log"; then
    passed=$((passed + 1))
    grep "^PASS" "$log"
    continue
  else
    reason=$(grep -m1 '^FAIL\|Assertion failed' "$log" || tail -n 1 "$log")
  fi

  # An xfail test is a listed known issue. It is reported but does not fail
  # the run.
  if [ "${flag:-}" = "xfail" ]; then
    known=$((known + 1))
    echo "KNOWN-FAIL $name $seed: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $name $seed: $reason"
  fi
done <"$list"

echo "known issues: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
