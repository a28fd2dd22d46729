#!/usr/bin/env bash
# Runs the top-level tests of dv/tests/list.txt and prints the totals.
# A line is "name seed [xfail]"; a test marked xfail is a listed known issue
# and is reported without failing the run.
set -u
bin="$1"
list="$2"
logdir="$3"
mkdir -p "$logdir"

passed=0
failed=0
known=0
while read -r name seed flag; do
  case "$name" in
    ""|\#*) continue ;;
  esac
  log="$logdir/$name-$seed.log"
  if "$bin" --test "$name" --seed "$seed" +verilator+rand+reset+2 >"$log" 2>&1 && grep -q "^PASS $name " "$log"; then
    passed=$((passed + 1))
    grep "^PASS\|^METRIC" "$log"
  elif [ "${flag:-}" = "xfail" ]; then
    known=$((known + 1))
    echo "KNOWN-FAIL $name $seed: $(grep -m1 '^FAIL' "$log" || tail -n 1 "$log")"
    grep "^METRIC" "$log"
  else
    failed=$((failed + 1))
    echo "FAIL $name $seed: $(grep -m1 '^FAIL' "$log" || tail -n 1 "$log")"
    grep "^METRIC" "$log"
  fi
done <"$list"

echo "known issues: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
