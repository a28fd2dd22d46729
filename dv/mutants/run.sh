#!/usr/bin/env bash
# Mutant runs, each row planted in its own copy of the RTL
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)

# Candidate lines: statements of the simulation file list, split into control
# (conditions, case items, state, valid and handshake flags) and the rest.
candidates() {
  grep -v '^[-+#]' "$root/rtl/mg_sim.f" | while read -r file; do
    [ -n "$file" ] && grep -n '' "$root/$file" | sed "s|^|$file:|"
  done | grep -v -E ':[0-9]+:\s*(//|$)' |
    grep -v -E ':[0-9]+:\s*(input|output|inout|reg|integer|genvar|localparam|parameter|module|endmodule|function|endfunction|`|\)|\.|begin|end\b|endcase|endgenerate|generate)' |
    grep -v -E ':[0-9]+:\s*wire\b[^=]*;' |
    grep -E '(=|\bif\b|\bcase\b|:\s*begin)' |
    if [ "$1" = control ]; then
      grep -E '(\bif\b|\belse\b|\bcase[xz]?\b|^[^:]+:[0-9]+:\s*[A-Z0-9_]+(, *[A-Z0-9_]+)*\s*:|(state|valid|busy|pending|grant|ready|done|wait|stall|hold|full|empty)\w*\s*<?=)'
    else
      grep -v -E '(\bif\b|\belse\b|\bcase[xz]?\b|^[^:]+:[0-9]+:\s*[A-Z0-9_]+(, *[A-Z0-9_]+)*\s*:|(state|valid|busy|pending|grant|ready|done|wait|stall|hold|full|empty)\w*\s*<?=)'
    fi
}

# The final draw, once the RTL has settled: 15 control lines and 15 others,
# each with shuf fed a fixed random source so the draw can be repeated.
draw() {
  candidates control | shuf -n 15 --random-source=<(yes mineola-gtd-control)
  candidates datapath | shuf -n 15 --random-source=<(yes mineola-gtd-datapath)
}

# Rows are file, line, old text, new text, test, seed and verdict, separated
# by tabs. The line is where the change landed when the row was written. The
# text decides, and a "\n" in it stands for a line break.
rows() {
  grep -v -E '^\s*(#|$)' "$1"
}

# Build cache. The copies differ in one RTL line, so ccache serves the
# testbench, the model and most of the generated C++ from earlier builds.
setup_cache() {
  local build="$1"
  command -v ccache >/dev/null 2>&1 || return 1
  export OBJCACHE=ccache
  export CCACHE_DIR="${MUTANT_CCACHE_DIR:-$build/ccache}"
  export CCACHE_BASEDIR="$build"
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_MAXSIZE=4G
}

# Plant a change in one file and print the line the change lands on
plant() {
  OLD="$2" NEW="$3" python3 -c '
import os, sys
path = sys.argv[1]
old = os.environ["OLD"].replace("\\n", "\n")
new = os.environ["NEW"].replace("\\n", "\n")
try:
    text = open(path, encoding="utf-8").read()
except OSError:
    print("missing-file")
    sys.exit(0)
count = text.count(old)
if count != 1:
    print("missing-text" if count == 0 else "ambiguous-text")
    sys.exit(0)
at = text.index(old)
same = len(os.path.commonprefix([old, new]))
open(path, "w", encoding="utf-8").write(text.replace(old, new))
print(text.count("\n", 0, at + same) + 1)
' "$1"
}

# Equivalence of the planted copy (gate) with the tree (gold), by an eqy
# script or by a SymbiYosys miter of the two proved in prove mode. Both read
# gold/ and gate/ relative to the mutant folder.
prove() {
  local id="$1" dir="$2" where="$3" script="$4"
  if [ ! -f "$root/$script" ]; then
    echo "ERROR $id $where: no proof script $script, not proved"
    return
  fi
  local tool=eqy
  case "$script" in *.sby) tool=sby ;; esac
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "ERROR $id $where: $tool not found, not proved"
    return
  fi
  ln -s "$root" "$dir/gold"
  ln -s . "$dir/gate"
  local side
  for side in gold gate; do
    grep -v -E '^\s*(#|$|[-+])' "$root/rtl/mg_sim.f" | sed "s|^|$side/|" >"$dir/$side.f"
  done
  local base="${script%.*}"

  # A reset-value proof reads a top written afresh from the module as it is
  # now, so it follows changes to the ports.
  if [ -f "$root/$base.args" ]; then
    local read top
    read=$(grep -m1 '^read_slang -I gold/' "$root/$script")
    top=$(sed -n 's/.* --top \([A-Za-z0-9_]*\).*/\1/p' <<<"$read")
    eval "set -- $(cat "$root/$base.args")"
    if ! (cd "$dir" && yosys -q -p "$read; hierarchy -top $top; write_json reset_ports.json" >"$dir/top.log" 2>&1 &&
      python3 "$root/dv/mutants/reset_top.py" reset_ports.json "$top" "${top}_reset_top.v" "$@" >>"$dir/top.log" 2>&1); then
      echo "ERROR $id $where: the top of $script could not be written, not proved"
      return
    fi
  fi

  local rc status=eqy
  if [ "$tool" = sby ]; then
    cp "$root/$script" "$dir/proof.sby"
    cp "$root/${base}_miter.v" "$dir/"
    (cd "$dir" && timeout "${MUTANT_TIMEOUT:-1800}" sby -f proof.sby -d "$dir/sby" >"$dir/sby.log" 2>&1)
    rc=$?
    status=sby
  else
    (cd "$dir" && timeout "${MUTANT_TIMEOUT:-1800}" eqy -j "${MUTANT_PROOF_JOBS:-2}" -f "$root/$script" -d "$dir/eqy" \
      >"$dir/eqy.log" 2>&1)
    rc=$?
    # eqy only warns about a grouped or unmatched name that is in neither
    # design, and a stale name would let the proof pass on other partitions.
    if grep -q 'Cannot find' "$dir/eqy.log"; then
      echo "ERROR $id $where: $script names a register that is not there ($(grep -m1 -o 'Cannot find.*' "$dir/eqy.log")), not proved"
      return
    fi
  fi
  if [ "$rc" = 0 ] && [ -f "$dir/$status/PASS" ]; then
    echo "PROVED $id $where: equivalent by $script"
  elif [ "$rc" = 124 ]; then
    echo "ERROR $id $where: $script timed out, not proved"
  else
    echo "ERROR $id $where: $script ended with status $rc and no proof, not proved"
  fi
}

# One row of the table, judged as its verdict says, in one output line
one() {
  local build="$1" table="$2" number="$3"
  local id file line old new test seed verdict
  id=$(printf 'm%02d' "$number")
  IFS=$'\t' read -r file line old new test seed verdict <<<"$(rows "$table" | sed -n "${number}p")"
  local dir="$build/$id"
  local log="$dir/run.log"

  # Only rtl/ is copied, because the plant writes into it. The rest is linked.
  case "$file" in
    rtl/*) ;;
    *)
      echo "ERROR $id $file: not a file under rtl/"
      return
      ;;
  esac
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/"
  ln -s "$root/dv" "$root/sw" "$root/syn" "$root/Makefile" "$dir/"

  local found
  found=$(plant "$dir/$file" "$old" "$new")
  case "$found" in
    '' | *[!0-9]*)
      echo "ERROR $id $file: ${found:-apply failed}"
      return
      ;;
  esac
  local where="$file:$line"
  [ "$found" != "$line" ] && where="$where (now line $found)"

  case "$verdict" in
    waived\ *)
      echo "WAIVED $id $where: ${verdict#waived }"
      return
      ;;
    equivalent\ *)
      local start=$SECONDS outcome
      outcome=$(prove "$id" "$dir" "$where" "${verdict#equivalent }")
      echo "$outcome ($((SECONDS - start)) s)"
      return
      ;;
  esac

  # In a full run, wait for the build of the tree, which fills the cache
  if [ -n "${MUTANT_BASE_DONE:-}" ]; then
    while [ ! -f "$MUTANT_BASE_DONE" ]; do sleep 1; done
    if [ "$(cat "$MUTANT_BASE_DONE")" != 0 ]; then
      echo "ERROR $id $where: the unplanted tree does not build, not a kill"
      return
    fi
  fi

  local start=$SECONDS rc
  timeout "${MUTANT_TIMEOUT:-1800}" make -C "$dir" BUILD="$dir/build" JOBS="${MUTANT_BUILD_JOBS:-1}" \
    ${MUTANT_VFLAGS:+VFLAGS="$MUTANT_VFLAGS"} tb >"$dir/build.log" 2>&1
  rc=$?
  if [ "$rc" = 124 ]; then
    echo "ERROR $id $where: wall-clock time-out in the build, not a kill"
    return
  elif [ "$rc" != 0 ]; then
    echo "ERROR $id $where: build failed, not a kill"
    return
  fi
  local built=$((SECONDS - start))

  # A kill is a failed check, a failed assertion or the watchdog of the test.
  # A stimulus error or a stray exception is a fault of the testbench.
  timeout "${MUTANT_TIMEOUT:-1800}" "$dir/build/tb/Vmg_sweeper" --test "$test" --seed "$seed" \
    +verilator+rand+reset+2 >"$log" 2>&1
  rc=$?
  local took="build ${built} s, run $((SECONDS - start - built)) s"
  local verdict_line
  verdict_line=$(grep -m1 -E "^(PASS|FAIL) $test $seed( |\$)" "$log" | cut -c1-160)
  if [ "$rc" = 124 ]; then
    echo "ERROR $id $where: wall-clock time-out in $test, not a kill ($took)"
  elif [ "$rc" = 0 ] && [ "${verdict_line%% *}" = PASS ]; then
    echo "SURVIVED $id $where: $test $seed passed ($took)"
  elif [ "$rc" = 1 ] && [ "${verdict_line%% *}" = FAIL ] &&
    ! grep -q -E "^FAIL $test $seed (unknown test|stimulus error|exception)" <<<"$verdict_line"; then
    echo "KILLED $id $where: $verdict_line ($took)"
  else
    echo "ERROR $id $where: $test ended with status $rc and ${verdict_line:-no verdict}, not a kill ($took)"
  fi
}

# draw, one row (one BUILD_DIR TABLE N) or every row (BUILD_DIR [TABLE])
if [ "${1:-}" = draw ]; then
  draw
  exit 0
fi
if [ "${1:-}" = one ]; then
  shift
  build=$(mkdir -p "${1:?usage: run.sh one BUILD_DIR TABLE N}" && cd "$1" && pwd)
  setup_cache "$build"
  one "$build" "${2:?usage: run.sh one BUILD_DIR TABLE N}" "${3:?usage: run.sh one BUILD_DIR TABLE N}"
  exit 0
fi

build=$(mkdir -p "${1:?usage: run.sh BUILD_DIR [TABLE]}" && cd "$1" && pwd)
table="${2:-$root/dv/mutants/mutants.tsv}"
results="$build/results.txt"
start=$SECONDS

# table checks
rows "$table" >"$build/rows.tsv"
total=$(wc -l <"$build/rows.tsv")
if [ "$total" -eq 0 ]; then
  echo "FAIL mutants: no mutants in $table"
  exit 1
fi
if awk -F'\t' 'NF != 7 || $2 !~ /^[0-9]+$/ || $6 !~ /^[0-9]+$/ ||
  $7 !~ /^(kill|equivalent [^ ]+|waived .*[^ ].*)$/ {bad = 1} END {exit !bad}' "$build/rows.tsv"; then
  echo "FAIL mutants: a row of $table does not have seven tab-separated fields ending in a verdict"
  exit 1
fi
missing=$(awk -F'\t' '$7 == "kill" {print $5}' "$build/rows.tsv" | sort -u | while read -r test; do
  grep -q "{\"$test\", " "$root/dv/tb/tb_tests.cpp" || echo "$test"
done)
if [ -n "$missing" ]; then
  echo "FAIL mutants: no test named" $missing "in the registry of dv/tb/tb_tests.cpp"
  exit 1
fi

setup_cache "$build" || echo "mutants: no ccache, so every mutant is built from scratch"

# The unplanted tree is built once beside the proofs, so the mutant builds
# find the testbench, the model and the Verilator runtime in the cache.
export MUTANT_BASE_DONE="$build/base.done"
rm -f "$MUTANT_BASE_DONE"
rm -rf "$build/base" && mkdir -p "$build/base"
cp -r "$root/rtl" "$build/base/"
ln -s "$root/dv" "$root/sw" "$root/syn" "$root/Makefile" "$build/base/"
(
  timeout "${MUTANT_TIMEOUT:-1800}" make -C "$build/base" BUILD="$build/base/build" JOBS="${MUTANT_BASE_JOBS:-2}" ${MUTANT_VFLAGS:+VFLAGS="$(
    sed "s/-j ${MUTANT_BUILD_JOBS:-1} /-j ${MUTANT_BASE_JOBS:-2} /" <<<"$MUTANT_VFLAGS")"} tb >"$build/base/build.log" 2>&1
  echo $? >"$MUTANT_BASE_DONE.new"
  mv "$MUTANT_BASE_DONE.new" "$MUTANT_BASE_DONE"
) &

# Proofs first, because they take longest, then the mutants to be killed
order=$(awk -F'\t' '{print ($7 ~ /^equivalent / ? 0 : 1), NR}' "$build/rows.tsv" | sort -n -s -k1,1 | cut -d' ' -f2)
xargs -P "${MUTANT_JOBS:-4}" -I{} "$0" one "$build" "$build/rows.tsv" {} <<<"$order" >"$results"
wait

# Every row must be killed or proved equivalent, and at most two may be
# waived, each with its reason.
sort -k2,2 "$results"
killed=$(grep -c '^KILLED' "$results")
proved=$(grep -c '^PROVED' "$results")
waived=$(grep -c '^WAIVED' "$results")
survived=$(grep -c '^SURVIVED' "$results")
errors=$(grep -c '^ERROR' "$results")
to_kill=$(awk -F'\t' '$7 == "kill"' "$build/rows.tsv" | wc -l)
to_prove=$(awk -F'\t' '$7 ~ /^equivalent /' "$build/rows.tsv" | wc -l)
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $survived survived," \
  "$errors not judged, of $total, in $((SECONDS - start)) s"
if [ "$killed" -eq "$to_kill" ] && [ "$proved" -eq "$to_prove" ] && [ "$waived" -le 2 ] &&
  [ "$((killed + proved + waived))" -eq "$total" ]; then
  exit 0
fi
[ "$waived" -gt 2 ] && echo "FAIL mutants: $waived rows waived, at most 2 may be"
[ "$((killed + proved + waived))" -ne "$total" ] && echo "FAIL mutants: every row must be killed or proved equivalent"
exit 1
