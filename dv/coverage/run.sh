#!/usr/bin/env bash
# Coverage run of the unit benches and the top-level tests, then the report
# Usage: run.sh BUILD_DIR [all | tests | report | units [NAME...]]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cov=$(mkdir -p "$1" && cd "$1" && pwd)
stage="${2:-all}"
shift $(($# < 2 ? $# : 2))
jobs="${JOBS:-2}"
tests="${MG_COV_TESTS:-$root/dv/coverage/tests.txt}"
status=0

# The unit benches build and run beside the testbench build, each lane with
# half the jobs. The tests then take every job, and the unit lane's last runs
# overlap them a little.
unit_jobs=$(((jobs + 1) / 2))
tb_jobs=$((jobs - unit_jobs > 0 ? jobs - unit_jobs : 1))

MG_VERILATOR=$(command -v "${VERILATOR:-verilator}") || {
  echo "FAIL coverage: no Verilator on the PATH"
  exit 1
}
export MG_VERILATOR
wrapper="$root/dv/coverage/bin/verilator"

# The tick bench calls verilator by name, so the wrapper goes first on the PATH.
export PATH="$root/dv/coverage/bin:$PATH"

run_units() {
  for makefile in "$root"/dv/unit/*/Makefile; do
    unit=$(basename "$(dirname "$makefile")")
    if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$unit"; then
      continue
    fi
    data="$cov/data/unit-$unit"
    rm -rf "$data" && mkdir -p "$data" "$cov/unit/$unit"
    echo "coverage: unit $unit"
    if MG_COV_DIR="$data" MG_COV_JOBS="$unit_jobs" "${MAKE:-make}" -C "$root/dv/unit/$unit" \
      BUILD="$cov/unit/$unit" VERILATOR="$wrapper" JOBS="$unit_jobs" run >"$cov/unit-$unit.log" 2>&1; then
      echo "PASS unit $unit"
    else
      echo "FAIL unit $unit (log $cov/unit-$unit.log)"
      status=1
    fi
  done
  return $status
}

run_tests() {
  data="$cov/data/tests"
  rm -rf "$data" && mkdir -p "$data"
  echo "coverage: top-level testbench"
  # make does not see the coverage files, so a change there forces a new build.
  if [ -e "$cov/tb/Vmg_sweeper" ] && [ -n "$(find "$root/dv/coverage" -newer "$cov/tb/Vmg_sweeper")" ]; then
    rm -f "$cov/tb/Vmg_sweeper"
  fi
  if ! MG_COV_JOBS="$tb_jobs" "${MAKE:-make}" -C "$root" BUILD="$cov" VERILATOR="$wrapper" JOBS="$tb_jobs" tb \
    >"$cov/tb-build.log" 2>&1; then
    tail -n 30 "$cov/tb-build.log"
    echo "FAIL coverage: testbench build"
    status=1
    return
  fi
  echo "coverage: tests of $tests"
  MG_COV_DIR="$data" JOBS="$jobs" "$root/dv/run_tests.sh" "$cov/tb/Vmg_sweeper" "$tests" "$cov/tests" || status=1
}

case "$stage" in
  units) unit_jobs=$jobs; run_units "$@" || status=1 ;;
  tests) tb_jobs=$jobs; run_tests ;;
  report) ;;
  all)
    run_units &
    units=$!
    run_tests
    wait "$units" || status=1
    ;;
  *) echo "usage: run.sh BUILD_DIR [all | tests | report | units [NAME...]]"; exit 2 ;;
esac

python3 "$root/dv/coverage/report.py" --root "$root" --build "$cov" \
  --exclusions "$root/dv/coverage/exclusions" "$cov"/data/*/ || status=1
exit $status
