#!/usr/bin/env bash
# ============================================================================
# mutants.sh : run each mutant of the table against its test
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

# ---- Settings ----
BUILD_DIR=${BUILD_DIR:-build}
VERILATOR=${VERILATOR:-verilator}
TOP=${TOP:-pa_top}
RTL_LIST=${RTL_LIST:-rtl/pa_rtl.f}
MACRO_LIST=${MACRO_LIST:-rtl/pa_macros_sim.f}
EQY=${EQY:-eqy}
SBY=${SBY:-sby}
MUTANT_DIR=${MUTANT_DIR:-$BUILD_DIR/mutants}
MUTANT_JOBS=${MUTANT_JOBS:-$(nproc)}
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-900}
MUTANT_IDS=${MUTANT_IDS:-}
MUTANT_UNITS=${MUTANT_UNITS:-}
TABLE=dv/mutants/mutants.tsv
KILLERS=dv/mutants/killers.tsv
WAIVERS=dv/mutants/waivers.tsv
EQUIVALENT_DIR=dv/mutants/equivalent
MAX_WAIVERS=2
COPIED=(rtl dv tools Makefile)

fail() {
  echo "mutants: error: $*" >&2
  exit 1
}

for tool in make "$VERILATOR" timeout xargs awk; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
for file in "$TABLE" "$RTL_LIST" "$MACRO_LIST" "${COPIED[@]}"; do
  test -e "$file" || fail "$file is missing"
done
if compgen -G "$EQUIVALENT_DIR/*.eqy" > /dev/null; then
  command -v "$EQY" > /dev/null || fail "$EQY not found"
fi
if compgen -G "$EQUIVALENT_DIR/*.sby" > /dev/null; then
  command -v "$SBY" > /dev/null || fail "$SBY not found"
fi

# ---- Table, killing tests and waivers ----
# A row of the table is id, unit, file, line, class, old text, new text and
# test. A killing test recorded later replaces the row's test, because the
# table itself is never edited.
header=$(head -n 1 "$TABLE")
test "$header" = $'id\tunit\tfile\tline\tclass\told\tnew\ttest' || fail "$TABLE has an unexpected header"

declare -A killer=()
if [ -f "$KILLERS" ]; then
  while IFS=$'\t' read -r id test; do
    [[ -z "$id" || "$id" == \#* ]] && continue
    killer[$id]=$test
  done < "$KILLERS"
fi

declare -A waived=()
if [ -f "$WAIVERS" ]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z "$id" || "$id" == \#* ]] && continue
    test -n "$reason" || fail "waiver of $id has no reason"
    waived[$id]=$reason
  done < "$WAIVERS"
fi
test ${#waived[@]} -le $MAX_WAIVERS || fail "${#waived[@]} waivers, at most $MAX_WAIVERS are allowed"

rows=()
while IFS= read -r row; do
  IFS=$'\t' read -r id unit _ <<< "$row"
  if [ -n "$MUTANT_IDS" ] && [[ " $MUTANT_IDS " != *" $id "* ]]; then continue; fi
  if [ -n "$MUTANT_UNITS" ] && [[ " $MUTANT_UNITS " != *" $unit "* ]]; then continue; fi
  rows+=("$row")
done < <(tail -n +2 "$TABLE")
test ${#rows[@]} -gt 0 || fail "no mutant is selected"

test_of() {
  local id=$1 test=$2
  echo "${killer[$id]:-$test}"
}

mkdir -p "$MUTANT_DIR"
MUTANT_DIR=$(cd "$MUTANT_DIR" && pwd)
export VERILATOR TOP RTL_LIST MACRO_LIST EQY SBY MUTANT_DIR MUTANT_TIMEOUT EQUIVALENT_DIR
export COPIED_LIST="${COPIED[*]}"

# ---- One run in a copy ----
# Prints pass, fail or time-out. A run that reaches the time limit is not a
# kill, so the limit is told apart from a failing test by the elapsed time.
run_test() {
  local copy=$1 test=$2 start elapsed status
  local name=${test//:/.}
  start=$(date +%s)
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    make -C "$copy" --no-print-directory test TESTS="$test" BUILD_DIR=build \
    TEST_TIMEOUT="$MUTANT_TIMEOUT" > "$copy/make.log" 2>&1 || true
  elapsed=$(( $(date +%s) - start ))
  echo "$elapsed" > "$copy/seconds"
  status=$(cat "$copy/build/test/$name/status" 2> /dev/null || echo none)
  if [ "$status" = fail ] && [ "$elapsed" -ge "$MUTANT_TIMEOUT" ]; then
    echo time-out
  else
    echo "$status"
  fi
}
export -f run_test

make_copy() {
  local copy=$1
  rm -rf "$copy" && mkdir -p "$copy"
  # shellcheck disable=SC2086
  cp -r $COPIED_LIST "$copy/"
}
export -f make_copy

# ---- One mutant ----
# Prints: id, status, test, seconds.
run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$MUTANT_DIR/$id current status seconds=0
  make_copy "$copy"

  # Edits elsewhere in the file move a line without changing it, so a line
  # that left its number is found again by its text, if it occurs once.
  current=$(sed -n "${line}p" "$copy/$file" 2> /dev/null | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    local matches
    matches=$(OLD_TEXT=$old awk '{ text = $0; sub(/^[[:space:]]+/, "", text); sub(/[[:space:]]+$/, "", text) }
                                 text == ENVIRON["OLD_TEXT"] { print NR }' "$copy/$file" 2> /dev/null)
    if [ "$(printf '%s\n' "$matches" | grep -c .)" -ne 1 ]; then
      printf '%s\t%s\t%s\t%s\n' "$id" line-gone "$test" 0
      return
    fi
    line=$matches
  fi

  # Apply the fault, keeping the line's indentation
  mkdir -p "$copy/original/$(dirname "$file")"
  cp "$copy/$file" "$copy/original/$file"
  NEW_TEXT=$new awk -v target="$line" \
    'NR == target { match($0, /^[[:space:]]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]; next } { print }' \
    "$copy/original/$file" > "$copy/$file"

  # Build check of the mutated design
  if ! (cd "$copy" && "$VERILATOR" --lint-only -Wno-fatal --top-module "$TOP" \
          -f "$RTL_LIST" -f "$MACRO_LIST") > "$copy/build.log" 2>&1; then
    printf '%s\t%s\t%s\t%s\n' "$id" no-build "$test" 0
    return
  fi

  status=$(run_test "$copy" "$test")
  seconds=$(cat "$copy/seconds")
  case $status in
    fail) status=killed ;;
    pass) status=survived ;;
    time-out) ;;
    *) status=error ;;
  esac

  # A survivor with a proof is checked against the original: an equivalence
  # script (.eqy) from the copy's root, or a miter (.sby) from its folder.
  if [ "$status" = survived ]; then
    if [ -f "$copy/$EQUIVALENT_DIR/$id.eqy" ]; then
      if (cd "$copy" && TMPDIR=/tmp "$EQY" -f -d eqy "$EQUIVALENT_DIR/$id.eqy") > "$copy/proof.log" 2>&1; then
        status=equivalent
      else
        status=not-equivalent
      fi
    elif [ -f "$copy/$EQUIVALENT_DIR/$id.sby" ]; then
      if (cd "$copy/$EQUIVALENT_DIR" && TMPDIR=/tmp "$SBY" -f "$id.sby") > "$copy/proof.log" 2>&1; then
        status=equivalent
      else
        status=not-equivalent
      fi
    fi
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$status" "$test" "$seconds"
}
export -f run_mutant

# ---- Reference runs ----
# Every test must pass on the unchanged design, or a failing mutant run says
# nothing about the fault.
declare -A tests_used=()
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id _ _ _ _ _ _ test <<< "$row"
  tests_used[$(test_of "$id" "$test")]=1
done

reference_runs() {
  local test=$1 copy=$MUTANT_DIR/reference/${1//:/.}
  make_copy "$copy"
  printf '%s\t%s\n' "$test" "$(run_test "$copy" "$test")"
}
export -f reference_runs

echo "mutants: reference runs of ${#tests_used[@]} tests"
reference_failed=0
while IFS=$'\t' read -r test status; do
  if [ "$status" != pass ]; then
    echo "reference $status  $test"
    reference_failed=1
  fi
done < <(printf '%s\n' "${!tests_used[@]}" | sort | xargs -P "$MUTANT_JOBS" -I{} bash -c 'reference_runs "$@"' _ {})
test $reference_failed -eq 0 || fail "a test fails on the unchanged design"

# ---- Lines since the draw ----
# Edits elsewhere in a file move a drawn line. Where the history is at hand,
# each row's line is carried from the commit that added the row to the work
# tree through the diff between them, and a line that the diff changed is
# gone (0). Without history the line keeps its number, and the run looks for
# its text instead.
map_line() {
  local row_number=$1 file=$2 line=$3 commit
  commit=$(git blame --porcelain -L "$row_number,$row_number" -- "$TABLE" 2> /dev/null | head -n 1 | cut -d' ' -f1)
  if [ -z "$commit" ] || [[ "$commit" =~ ^0+$ ]]; then
    echo "$line"
    return
  fi
  git diff -U0 "$commit" -- "$file" | python3 -c '
import re, sys
line = int(sys.argv[1])
shift = 0
for text in sys.stdin:
    hunk = re.match(r"@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", text)
    if not hunk:
        continue
    old_start, old_count = int(hunk[1]), int(hunk[2] or 1)
    new_count = int(hunk[4] or 1)
    if old_count == 0:
        if old_start < line:
            shift += new_count
        continue
    if old_start <= line < old_start + old_count:
        print(0)
        sys.exit()
    if old_start + old_count <= line:
        shift += new_count - old_count
print(line + shift)
' "$line"
}

declare -A row_number_of=()
number=1
while IFS= read -r row; do
  number=$((number + 1))
  row_number_of[${row%%$'\t'*}]=$number
done < <(tail -n +2 "$TABLE")

# ---- Mutant runs ----
echo "mutants: ${#rows[@]} mutants, $MUTANT_JOBS at a time"
jobs_file=$MUTANT_DIR/jobs
: > "$jobs_file"
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file line class old new test <<< "$row"
  line=$(map_line "${row_number_of[$id]}" "$file" "$line")
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$(test_of "$id" "$test")" >> "$jobs_file"
done

results=$MUTANT_DIR/results.tsv
xargs -0 -n 6 -P "$MUTANT_JOBS" bash -c 'run_mutant "$@"' _ < "$jobs_file" | sort > "$results.runs"

# ---- Results ----
declare -A unit_of=() class_of=() place_of=()
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file line class _ <<< "$row"
  unit_of[$id]=$unit
  class_of[$id]=$class
  place_of[$id]=$file:$line
done

total=0 killed=0 survived=0 no_build=0 equivalent=0 waived_count=0 not_run=0
printf 'id\tunit\tclass\tplace\tstatus\ttest\tseconds\n' > "$results"
while IFS=$'\t' read -r id status test seconds; do
  total=$((total + 1))
  if [ "$status" = survived ] && [ -n "${waived[$id]:-}" ]; then
    status=waived
  fi
  case $status in
    killed) killed=$((killed + 1)) ;;
    survived | not-equivalent) survived=$((survived + 1)) ;;
    no-build) no_build=$((no_build + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    waived) waived_count=$((waived_count + 1)) ;;
    *) not_run=$((not_run + 1)) ;;
  esac
  printf '%-4s %-14s %-9s %-8s %-30s %s\n' "$id" "$status" "${unit_of[$id]}" "${class_of[$id]}" \
    "${place_of[$id]}" "$test"
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "${unit_of[$id]}" "${class_of[$id]}" "${place_of[$id]}" \
    "$status" "$test" "$seconds" >> "$results"
done < "$results.runs"
rm -f "$results.runs" "$jobs_file"

test "$total" -eq ${#rows[@]} || not_run=$((not_run + ${#rows[@]} - total))

echo "killed $killed of ${#rows[@]}, survived $survived, no-build $no_build"
echo "equivalent $equivalent, waived $waived_count, not run $not_run (time-out, line gone or error)"
echo "results: $results"

# No-build and line-gone rows leave the table, and a later draw replaces
# them, so until then they fail the run like a survivor does.
test $((survived + no_build + not_run)) -eq 0
