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

failed=0
for proof in "$@"; do
  dir="$out/${proof/:/_}"
  rc=$(cat "$dir.rc" 2>/dev/null || echo 1)
  secs=$(cat "$dir.time" 2>/dev/null || echo "?")
  if [ "$rc" = 0 ] && grep -q "DONE (PASS" "$dir.log"; then
    echo "PASS $proof ${secs}s"
  else
    failed=$((failed + 1))
    status=$(grep -o "DONE ([A-Z]*" "$dir.log" | tail -n 1 | tr -d '(' | cut -d' ' -f2)
    echo "FAIL $proof ${secs}s ${status:-no result}, see $dir.log"
    grep "failed assertion\|ERROR" "$dir.log" | head -n 5
  fi
done
echo "$(($# - failed)) passed, $failed failed"
[ "$failed" -eq 0 ]
