#!/usr/bin/env bash
# Runs SymbiYosys proofs side by side and fails unless every one passes.
# Usage: run_formal.sh OUT_DIR JOBS PROOF...   (PROOF is name or name:task)
set -u
out="$1"
jobs="$2"
shift 2
here="$(cd "$(dirname "$0")" && pwd)"
export TMPDIR=/tmp
mkdir -p "$out"

run_one() {
  proof="$1"
  name="${proof%%:*}"
  task=""
  case "$proof" in *:*) task="${proof#*:}" ;; esac
  dir="$out/${proof/:/_}"
  start=$(date +%s)
  # sby stops a proof at its own timeout option, this one is a safety net
  (cd "$here" && timeout 900 sby -f -d "$dir" "$name.sby" $task) >"$dir.log" 2>&1
  echo $? >"$dir.rc"
  echo $(($(date +%s) - start)) >"$dir.time"
}
export -f run_one
export out here

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# A cover task passes only when every cover statement of its model has a
# reached line, so a cover that sby leaves without a status fails as well
covers_reached() {
  dir="$1"
  names=$(sed -n 's/^ *cell \$cover \\\?\(.*\)$/\1/p' "$dir/model/design_prep.il" 2>/dev/null)
  [ -n "$names" ] || { echo "  no cover statements in the model"; return 1; }
  missing=0
  for name in $names; do
    step=$(sed -n "s/.*summary: *reached cover statement [^ ]*\.${name##*.} at .* step \([0-9]*\)$/\1/p" \
      "$dir.log" | head -n 1)
    if [ -n "$step" ]; then
      echo "  ${name##*.} step $step"
    else
      echo "  ${name##*.} not reached"
      missing=$((missing + 1))
    fi
  done
  [ "$missing" -eq 0 ]
}

failed=0
for proof in "$@"; do
  dir="$out/${proof/:/_}"
  rc=$(cat "$dir.rc" 2>/dev/null || echo 1)
  secs=$(cat "$dir.time" 2>/dev/null || echo "?")
  cover=0
  grep -qx "mode cover" "$dir/config.sby" 2>/dev/null && cover=1
  if [ "$cover" = 1 ]; then
    detail=$(covers_reached "$dir")
    covers_ok=$?
  fi
  if [ "$rc" = 0 ] && grep -q "DONE (PASS" "$dir.log" && { [ "$cover" = 0 ] || [ "$covers_ok" = 0 ]; }; then
    echo "PASS $proof ${secs}s"
    [ "$cover" = 1 ] && echo "$detail"
  else
    failed=$((failed + 1))
    status=$(grep -o "DONE ([A-Z]*" "$dir.log" | tail -n 1 | tr -d '(' | cut -d' ' -f2)
    [ "$status" = PASS ] && status="PASS with covers missing"
    echo "FAIL $proof ${secs}s ${status:-no result}, see $dir.log"
    [ "$cover" = 1 ] && echo "$detail"
    grep "failed assertion\|ERROR" "$dir.log" | head -n 5
  fi
done
echo "$(($# - failed)) passed, $failed failed"
[ "$failed" -eq 0 ]
