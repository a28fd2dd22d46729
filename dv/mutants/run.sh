#!/usr/bin/env bash
# Mutant runs, each row planted in its own copy of the RTL
# Usage: run.sh BUILD_DIR [TABLE]    run every row, MUTANT_JOBS at a time
#        run.sh draw                 draw the candidate lines for a new table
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

# Rows are file, line, old text, new text, test and seed, separated by tabs.
# The line is where the text was when the row was written. The text decides.
rows() {
  grep -v -E '^\s*(#|$)' "$1"
}

# One mutant: copy, plant, build, run, judge. Prints one result line.
one() {
  local build="$1" table="$2" number="$3"
  local id file line old new test seed
  id=$(printf 'm%02d' "$number")
  IFS=$'\t' read -r file line old new test seed <<<"$(rows "$table" | sed -n "${number}p")"
  local dir="$build/$id"
  local log="$dir/run.log"
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/syn" "$root/Makefile" "$dir/"

  local found
  found=$(OLD="$old" NEW="$new" python3 - "$dir/$file" <<'EOF'
import os, sys
path = sys.argv[1]
old, new = os.environ["OLD"], os.environ["NEW"]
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
open(path, "w", encoding="utf-8").write(text.replace(old, new))
print(text.count("\n", 0, at) + 1)
EOF
  )
  case "$found" in
    '' | *[!0-9]*)
      echo "ERROR $id $file: ${found:-apply failed}"
      return
      ;;
  esac
  local moved=""
  [ "$found" != "$line" ] && moved=" (now line $found)"

  if ! make -C "$dir" BUILD="$dir/build" JOBS="${MUTANT_BUILD_JOBS:-1}" tb >"$dir/build.log" 2>&1; then
    echo "ERROR $id $file:$line$moved: build failed, not a kill"
    return
  fi

  # The test keeps its own cycle watchdog unless MUTANT_MAX_CYCLES sets one.
  timeout "${MUTANT_TIMEOUT:-1800}" "$dir/build/tb/Vmg_sweeper" --test "$test" --seed "$seed" \
    ${MUTANT_MAX_CYCLES:+--max-cycles "$MUTANT_MAX_CYCLES"} +verilator+rand+reset+2 >"$log" 2>&1
  local rc=$?
  if [ "$rc" = 124 ]; then
    echo "ERROR $id $file:$line$moved: wall-clock time-out in $test, not a kill"
  elif [ "$rc" = 0 ] && grep -q "^PASS $test $seed" "$log"; then
    echo "SURVIVED $id $file:$line$moved: $test $seed passed"
  elif [ "$rc" = 1 ] && grep -q "^FAIL $test $seed " "$log" && ! grep -q "^FAIL $test $seed unknown test" "$log"; then
    echo "KILLED $id $file:$line$moved: $(grep -m1 "^FAIL $test $seed " "$log" | cut -c1-160)"
  else
    echo "ERROR $id $file:$line$moved: $test ended with status $rc and no verdict, not a kill"
  fi
}

if [ "${1:-}" = draw ]; then
  draw
  exit 0
fi
if [ "${1:-}" = one ]; then
  shift
  one "$@"
  exit 0
fi

build=$(mkdir -p "${1:?usage: run.sh BUILD_DIR [TABLE]}" && cd "$1" && pwd)
table="${2:-$root/dv/mutants/mutants.tsv}"
results="$build/results.txt"

rows "$table" >"$build/rows.tsv"
total=$(wc -l <"$build/rows.tsv")
if [ "$total" -eq 0 ]; then
  echo "FAIL mutants: no mutants in $table"
  exit 1
fi
if awk -F'\t' 'NF != 6 || $2 !~ /^[0-9]+$/ || $6 !~ /^[0-9]+$/ {bad = 1} END {exit !bad}' "$build/rows.tsv"; then
  echo "FAIL mutants: a row of $table does not have six tab-separated fields"
  exit 1
fi

# Independent mutants side by side
seq 1 "$total" | xargs -P "${MUTANT_JOBS:-2}" -I{} "$0" one "$build" "$build/rows.tsv" {} >"$results"

sort "$results"
killed=$(grep -c '^KILLED' "$results")
survived=$(grep -c '^SURVIVED' "$results")
errors=$(grep -c '^ERROR' "$results")
echo "mutants: $killed killed, $survived survived, $errors not judged, of $total"
[ "$killed" -eq "$total" ] && [ "$((killed + survived + errors))" -eq "$total" ]
