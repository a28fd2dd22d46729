#!/usr/bin/env bash
# Runs the top-level tests of dv/tests/list.txt in parallel and prints the totals.
# A line is "name seed [xfail]". A test marked xfail is a listed known issue:
# it is run and reported, and does not fail the run.
set -u
bin="$1"
list="$2"
logdir="$3"
jobs="${JOBS:-$(nproc)}"
durations="${DURATIONS:-$(dirname "$0")/tests/durations.txt}"
mkdir -p "$logdir"

run_one() {
  local begin tenths
  begin=$(date +%s%N)
  "$bin" --test "$1" --seed "$2" +verilator+rand+reset+2 >"$logdir/$1-$2.log" 2>&1
  echo $? >"$logdir/$1-$2.rc"
  tenths=$((($(date +%s%N) - begin) / 100000000))
  echo "$1 $2 $((tenths / 10)).$((tenths % 10))" >"$logdir/$1-$2.time"
}
export -f run_one
export bin logdir

# Longest first, by the seconds of an earlier run, so that no long test starts
# last. A test without a recorded time goes first and the rest keep list order.
grep -v '^#' "$list" | awk 'NF {print $1, $2}' |
  awk -v file="$durations" '
    BEGIN { while ((getline line < file) > 0) { split(line, f, " "); if (f[1] !~ /^#/) seconds[f[1] " " f[2]] = f[3] } }
    { key = $1 " " $2; print (key in seconds ? seconds[key] : 1e9), NR, key }' |
  sort -k1,1gr -k2,2n | cut -d' ' -f3- |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one || true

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
  if [ "$rc" = 0 ] && grep -q "^PASS $name " "$log"; then
    passed=$((passed + 1))
    grep "^PASS" "$log"
  else
    reason=$(grep -m1 '^FAIL\|Assertion failed' "$log" || tail -n 1 "$log")
    if [ "${flag:-}" = "xfail" ]; then
      known=$((known + 1))
      echo "KNOWN-FAIL $name $seed: $reason"
    else
      failed=$((failed + 1))
      echo "FAIL $name $seed: $reason"
    fi
  fi
done <"$list"

echo "known issues: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
