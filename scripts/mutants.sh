#!/usr/bin/env bash
# ============================================================================
# mutants.sh : run each mutant of a block's table against its test
# ============================================================================
set -euo pipefail
export TIMEFORMAT="%3U %3S"
cd "$(dirname "$0")/.."

fail() {
  echo "mutants: error: $*" >&2
  exit 1
}

# ---- Block and step ----
# acq runs every row of its table. trk and mit run the rows of the units
# listed in their units.txt and report the others as not run. The steps are run ID (one
# row, which make runs as a job of its own) and report. With no step every
# row runs, one after another, and the report follows.
BLOCK=${1:-acq}
STEP=${2:-all}
OUT=$(realpath -m "${BUILD_DIR:-build}/mutants")
case $BLOCK in
  acq)
    TOP=${TOP:-pa_top} RTL_LIST=${RTL_LIST:-rtl/pa_rtl.f} FOLDER=dv/mutants PREFIX=M
    UNITS_FILE=
    ;;
  trk)
    TOP=${TOP:-pa_trk} RTL_LIST=${RTL_LIST:-rtl/pa_trk.f} FOLDER=dv/trk/mutants PREFIX=T
    UNITS_FILE=$FOLDER/units.txt
    OUT=$OUT/trk
    ;;
  mit)
    TOP=${TOP:-pa_mit} RTL_LIST=${RTL_LIST:-rtl/pa_mit.f} FOLDER=dv/mit/mutants PREFIX=X
    UNITS_FILE=$FOLDER/units.txt
    OUT=$OUT/mit
    ;;
  *)
    fail "unknown block $BLOCK (acq, trk or mit)"
    ;;
esac

VERILATOR=${VERILATOR:-verilator} MACRO_LIST=${MACRO_LIST:-rtl/pa_macros_sim.f}
LIMIT=${MUTANT_TIMEOUT:-900}
TABLE=$FOLDER/mutants.tsv WAIVERS=$FOLDER/waivers.tsv

for tool in make git timeout "$VERILATOR" eqy sby; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done

# ---- One mutant ----
# Prints the id, the outcome and the test, and keeps the line in
# OUT/ID.result. A build error or a wall-clock time-out is no kill. The
# simulation stops at its first error or failed assertion, which decides
# the kill as the whole run would. A survivor with a proof in equivalent/ is
# run against the unchanged file, which the copy keeps in original/.
mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 copy=$OUT/$1 code=0 result status
  rm -rf "$copy" "$OUT/$id.result" && mkdir -p "$copy/original/$(dirname "$file")"
  cp -r rtl dv tools Makefile "$copy/"
  cp "$file" "$copy/original/$file"

  if ! OLD=$old NEW=$new awk -v target="$line" 'NR == target {
         text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text); if (text != ENVIRON["OLD"]) exit 1
         match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]; applied = 1 }
       { print }
       END { if (!applied) exit 1 }' "$file" > "$copy/$file"; then
    echo "$id line-gone $test" | tee "$OUT/$id.result"
    return
  fi
  if ! (cd "$copy" && "$VERILATOR" --lint-only -Wno-fatal --top-module "$TOP" -f "$RTL_LIST" -f "$MACRO_LIST") \
       > "$copy/build.log" 2>&1; then
    echo "$id no-build $test" | tee "$OUT/$id.result"
    return
  fi

  timeout "$LIMIT" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$copy" --no-print-directory test \
    TESTS="$test" BUILD_DIR=build TEST_TIMEOUT=$((LIMIT + 60)) STOP_AT_FIRST_ERROR=1 \
    > "$copy/make.log" 2>&1 || code=$?
  result=$(cat "$copy/build/test/${test//:/.}/status" 2> /dev/null || echo none)
  case $code:$result in
    124:*) status=time-out ;;
    *:fail) status=killed ;;
    0:pass) status=survived ;;
    *) status=error ;;
  esac

  if [ "$status" = survived ] && [ -f "$FOLDER/equivalent/$id.eqy" ]; then
    (cd "$copy" && TMPDIR=/tmp timeout "$LIMIT" eqy -f -d eqy "$FOLDER/equivalent/$id.eqy") > "$copy/proof.log" 2>&1 \
      && status=equivalent || status=not-equivalent
  elif [ "$status" = survived ] && [ -f "$FOLDER/equivalent/$id.sby" ]; then
    (cd "$copy/$FOLDER/equivalent" && TMPDIR=/tmp timeout "$LIMIT" sby -f "$id.sby") > "$copy/proof.log" 2>&1 \
      && status=equivalent || status=not-equivalent
  fi
  if [ "$status" = survived ] && grep -q "^$id"$'\t' "$WAIVERS"; then
    status=waived
  fi
  echo "$id $status $test" | tee "$OUT/$id.result"
}

# ---- Table ----
# The table is committed before any run, every waiver has a reason, and a
# unit listed in units.txt must have rows.
units=""
check() {
  local unit
  test "$(head -n 1 "$TABLE")" = $'id\tunit\tfile\tline\tclass\told\tnew\ttest' || fail "$TABLE has an unexpected header"
  git ls-files --error-unmatch "$TABLE" > /dev/null 2>&1 && git diff --quiet HEAD -- "$TABLE" \
    || fail "$TABLE differs from the last commit, and the table is committed before any run"
  awk -F'\t' '/^[^#]/ && $2 == "" { exit 1 }' "$WAIVERS" || fail "a waiver has no reason"
  test "$(grep -c "^$PREFIX" "$WAIVERS")" -le 2 || fail "more than two waivers"
  if [ -n "$UNITS_FILE" ]; then
    test -f "$UNITS_FILE" || fail "$UNITS_FILE is missing"
    units=" $(sed 's/#.*//' "$UNITS_FILE" | xargs) "
    test "$units" != "  " || fail "$UNITS_FILE lists no unit"
    for unit in $units; do
      cut -f 2 "$TABLE" | grep -qx "$unit" || fail "$UNITS_FILE lists $unit, which has no rows in $TABLE"
    done
  fi
}

# ---- One row ----
# The row's CPU seconds (user and system) go to OUT/ID.cpu.
# Edits made since a row was drawn move its line. Reverse blame from the
# commit of the row gives the line's number now, or another commit where
# the line has since changed, and then the line is gone (0). A row of a unit
# that does not run yet is reported as not run.
run() {
  local id=$1 row fields head drawn last now line
  check
  mkdir -p "$OUT"
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print NR }' "$TABLE")
  [ -n "$row" ] || fail "$id is not a row of $TABLE"
  mapfile -d '' fields < <(awk -F'\t' -v row="$row" 'NR == row { for (i = 1; i <= 8; i++) printf "%s%c", $i, 0 }' "$TABLE")
  # id unit file line class old new test
  if [ -n "$UNITS_FILE" ] && [[ $units != *" ${fields[1]} "* ]]; then
    echo "$id not-run ${fields[7]}" | tee "$OUT/$id.result"
    return
  fi
  line=${fields[3]}
  head=$(git rev-parse HEAD)
  drawn=$(git blame --porcelain -L "$row,$row" -- "$TABLE" | cut -d' ' -f1 | head -n 1)
  if [ "$drawn" != "$head" ] && [[ ! $drawn =~ ^0+$ ]]; then
    read -r last now < <(git blame --porcelain --reverse "$drawn..HEAD" -L "$line,$line" -- "${fields[2]}" | head -n 1 | cut -d' ' -f1,2)
    [ "$last" = "$head" ] && line=$now || line=0
  fi
  { time mutant "$id" "${fields[2]}" "$line" "${fields[5]}" "${fields[6]}" "${fields[7]}"; } 2> "$OUT/$id.cpu"
}

# ---- Report ----
# Every row of the table needs a result from this build.
report() {
  local rows skipped passed id
  check
  rows=$(($(wc -l < "$TABLE") - 1))
  for id in $(tail -n +2 "$TABLE" | cut -f 1); do
    if [ -s "$OUT/$id.result" ]; then cat "$OUT/$id.result"; else echo "$id missing"; fi
  done | sort > "$OUT/results"
  column -t "$OUT/results"
  skipped=$(grep -c ' not-run ' "$OUT/results" || true)
  passed=$(grep -cE ' (killed|equivalent|waived) ' "$OUT/results" || true)
  echo "mutants: $BLOCK, $passed of $((rows - skipped)) killed, proved equivalent or waived"
  if [ "$skipped" -gt 0 ]; then
    echo "mutants: $BLOCK, $skipped of $rows not run, because their units are not listed in $UNITS_FILE"
  fi
  test "$passed" -eq "$((rows - skipped))"
}

case $STEP in
  run) run "${3:?run needs a mutant id}" ;;
  report) report ;;
  all)
    for id in $(tail -n +2 "$TABLE" | cut -f 1); do
      run "$id"
    done
    report
    ;;
  *) fail "unknown step $STEP (run ID or report)" ;;
esac
