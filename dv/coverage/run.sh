#!/usr/bin/env bash
# Coverage of the unit benches and the top-level tests
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cov=$(mkdir -p "$1" && cd "$1" && pwd)
stage="${2:-all}"
shift $(($# < 2 ? $# : 2))
jobs="${JOBS:-2}"
tests="${MG_COV_TESTS:-$root/dv/coverage/tests.txt}"
full="$root/dv/coverage/tests.txt"
status=0

# Job split. The unit benches run beside the testbench build with half the
# jobs each, and the tests then take every job while the last benches finish.
unit_jobs=$(((jobs + 1) / 2))
tb_jobs=$((jobs - unit_jobs > 0 ? jobs - unit_jobs : 1))

MG_VERILATOR=$(command -v "${VERILATOR:-verilator}") || {
  echo "FAIL coverage: no Verilator on the PATH"
  exit 1
}
export MG_VERILATOR
for tool in verilator_coverage lcov genhtml; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL coverage: no $tool on the PATH"
    exit 1
  fi
done
wrapper="$root/dv/coverage/bin/verilator"
build_inputs=("$root/dv/coverage/bin" "$root/dv/coverage/coverage.vlt" "$root"/dv/coverage/mg_cov_dump.*)

# Build cache. Every bench compiles the same Verilator runtime files, so
# ccache serves all but the first build of them, and a rerun gets back
# whatever did not change.
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${MG_COV_CCACHE_DIR:-$cov/ccache}"
  export CCACHE_BASEDIR="$cov"
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_MAXSIZE=4G
  ccache --zero-stats >/dev/null
else
  echo "coverage: no ccache, so every bench compiles the Verilator runtime afresh"
fi

# The tick bench calls verilator by name, so the wrapper goes first on the PATH.
export PATH="$root/dv/coverage/bin:$PATH"

run_units() {
  "${MAKE:-make}" --no-print-directory -k -j "$unit_jobs" -f "$root/dv/coverage/units.mk" \
    COV="$cov" ${1:+UNITS="$*"}
}

# The full coverage list must name every test of the test list exactly once,
# with the first seed the test list gives it, and nothing else.
check_full() {
  awk -v list="$root/dv/tests/list.txt" '
    BEGIN {
      while ((getline line < list) > 0) {
        split(line, f, " ")
        if (f[1] == "" || f[1] ~ /^#/) continue
        if (!(f[1] in seed)) { seed[f[1]] = f[2]; count++ }
      }
      if (!count) { print "FAIL coverage: no tests in " list; bad = 1 }
    }
    /^#/ || NF == 0 { next }
    NF != 2 || $2 !~ /^[0-9]+$/ { print "FAIL coverage: unparsed line " FNR " of " FILENAME ": " $0; bad = 1; next }
    !($1 in seed) { print "FAIL coverage: " $1 " is not in " list; bad = 1; next }
    $1 in seen { print "FAIL coverage: " $1 " listed twice"; bad = 1; next }
    $2 != seed[$1] { print "FAIL coverage: " $1 " has seed " $2 ", the test list gives " seed[$1]; bad = 1 }
    { seen[$1] = 1 }
    END {
      for (name in seed) if (!(name in seen)) { print "FAIL coverage: " name " is missing from " FILENAME; bad = 1 }
      exit bad
    }' "$1"
}

# A list written by pick_tests.sh names every test of the full list once,
# either to run or on a "# left out" line. A test added to the full list
# therefore fails the run until the selection is made again.
check_selection() {
  awk -v full="$full" '
    BEGIN {
      while ((getline line < full) > 0) {
        split(line, f, " ")
        if (f[1] != "" && f[1] !~ /^#/) seed[f[1]] = f[2]
      }
    }
    /^# left out / { name = $4; given = $5; run = 0 }
    /^#/ && !/^# left out / || NF == 0 { next }
    !/^#/ { name = $1; given = $2; run = 1 }
    NF != (run ? 2 : 5) || given !~ /^[0-9]+$/ { print "FAIL coverage: unparsed line " FNR " of " FILENAME ": " $0; bad = 1; next }
    !(name in seed) { print "FAIL coverage: " name " is not in " full; bad = 1; next }
    name in seen { print "FAIL coverage: " name " listed twice"; bad = 1; next }
    given != seed[name] { print "FAIL coverage: " name " has seed " given ", " full " gives " seed[name]; bad = 1 }
    { seen[name] = 1 }
    END {
      for (name in seed) if (!(name in seen)) { print "FAIL coverage: " name " of " full " is missing from " FILENAME; bad = 1 }
      exit bad
    }' "$1"
}

check_list() {
  check_full "$full" || return 1
  [ "$tests" -ef "$full" ] || check_selection "$tests"
}

run_tests() {
  data="$cov/data/tests"
  rm -rf "$data" && mkdir -p "$data"
  echo "coverage: top-level testbench"
  # make does not see the coverage build files, so a change there forces a
  # new build.
  if [ -e "$cov/tb/Vmg_sweeper" ] && [ -n "$(find "${build_inputs[@]}" -newer "$cov/tb/Vmg_sweeper")" ]; then
    rm -f "$cov/tb/Vmg_sweeper"
  fi
  # The selection runs for a few minutes only, so the build takes -O1 rather than -O2
  if ! MG_COV_JOBS="$tb_jobs" "${MAKE:-make}" -C "$root" BUILD="$cov" VERILATOR="$wrapper" JOBS="$tb_jobs" \
    TB_OPT="${COV_TB_OPT:--O1}" tb >"$cov/tb-build.log" 2>&1; then
    tail -n 30 "$cov/tb-build.log"
    echo "FAIL coverage: testbench build"
    status=1
    return
  fi
  echo "coverage: tests of $tests"
  check_list || status=1

  # The list is kept longest first, so the runner takes it in its own order.
  MG_COV_DIR="$data" JOBS="$jobs" DURATIONS=/dev/null "$root/dv/run_tests.sh" "$cov/tb/Vmg_sweeper" "$tests" "$cov/tests" || status=1

  # A test that passed and wrote no counts would quietly lower the figures.
  while read -r name seed _; do
    case "$name" in
      "" | \#*) continue ;;
    esac
    if ! compgen -G "$data/cov-Vmg_sweeper-$name-$seed-*.dat" >/dev/null; then
      echo "FAIL coverage: no coverage data from $name $seed"
      status=1
    fi
  done <"$tests"
}

# Every dump becomes a tracefile of its own before lcov merges them. The
# name of a point holds its hierarchy, so verilator_coverage would keep the
# points of the testbench, the dual tests and each unit bench apart, and lcov
# would count each of them as a branch of their line. lcov instead adds up
# the branches of a line across tracefiles that agree on them. The unit
# benches name the RTL by an absolute path or one relative to their build
# folder, which the merge turns into the path in the repository.
report() {
  local branches=(--rc branch_coverage=1) log="$cov/lcov.log" missing=0
  local benches=(tests) bench dump info tracefiles=()

  for bench in "$root"/dv/unit/*/Makefile; do
    benches+=("unit-$(basename "$(dirname "$bench")")")
  done
  for bench in "${benches[@]}"; do
    if ! compgen -G "$cov/data/$bench/*.dat" >/dev/null; then
      echo "FAIL coverage: no coverage data in $cov/data/$bench"
      missing=1
    fi
  done

  rm -rf "$cov/info" && mkdir -p "$cov/info"
  for dump in "$cov"/data/*/*.dat; do
    bench=$(basename "$(dirname "$dump")")
    info="$cov/info/$bench-$(basename "$dump" .dat).info"
    if ! verilator_coverage --write-info "$info" "$dump"; then
      echo "FAIL coverage: verilator_coverage --write-info $dump"
      return 1
    fi
    tracefiles+=(-a "$info")
  done

  # The substitution goes unused when only the testbench has run.
  if ! {
    lcov -q "${branches[@]}" --ignore-errors unused --substitute 's#^.*/((rtl|dv)/)#$1#' "${tracefiles[@]}" -o "$cov/all.info" &&
      lcov -q "${branches[@]}" --extract "$cov/all.info" 'rtl/*' -o "$cov/rtl.info" &&
      lcov -q "${branches[@]}" --extract "$cov/all.info" dv/checkers/mg_cover_checker.sv -o "$cov/cover.info" &&
      lcov "${branches[@]}" --summary "$cov/rtl.info" >"$cov/summary.txt" &&
      lcov "${branches[@]}" --list "$cov/rtl.info" >"$cov/list.txt" &&
      (cd "$root" && genhtml -q "${branches[@]}" -o "$cov/html" "$cov/rtl.info")
  } >"$log" 2>&1; then
    tail -n 20 "$log"
    echo "FAIL coverage: lcov or genhtml, see $log"
    return 1
  fi
  sed "/^Message summary/,\$d" "$cov/list.txt"
  echo "coverage: annotated sources in $cov/html/index.html"

  python3 "$root/dv/coverage/check.py" --root "$root" --summary "$cov/summary.txt" \
    --rtl "$cov/rtl.info" --cover "$cov/cover.info" || return 1
  return $missing
}

# stages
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

# report
report || status=1

[ -n "${OBJCACHE:-}" ] && [ "$stage" != report ] && ccache --print-stats | awk '/^(direct|preprocessed)_cache_hit|^cache_miss/ {printf "%s%s %s", sep, $1, $2; sep = ", "} END {print ""}' | sed 's/^/coverage: ccache /'

if [ $status -eq 0 ]; then
  echo "coverage: PASS"
else
  echo "coverage: FAIL"
fi
exit $status
