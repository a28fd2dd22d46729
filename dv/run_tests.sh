#!/usr/bin/env bash
# Runs the top-level tests of dv/tests/list.txt in parallel and prints the totals.
# A line is "name seed [xfail]". A test marked xfail is a listed known issue:
# it is run and reported, and does not fail the run.
set -u
bin="$1"
list="$2"
logdir="$3"
jobs="${JOBS:-$(nproc)}"
mkdir -p "$logdir"

grep -v '^#' "$list" | awk 'NF {print $1, $2}' | xargs -P "$jobs" -L 1 sh -c \
  '"$0" --test "$2" --seed "$3" +verilator+rand+reset+2 >"$1/$2-$3.log" 2>&1; echo $? >"$1/$2-$3.rc"' \
  "$bin" "$logdir" || true

passed=0
failed=0
known=0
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
