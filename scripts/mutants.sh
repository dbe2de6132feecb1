#!/usr/bin/env bash
# ============================================================================
# mutants.sh : run each mutant of the table against its test
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

export VERILATOR=${VERILATOR:-verilator} TOP=${TOP:-pa_top}
export RTL_LIST=${RTL_LIST:-rtl/pa_rtl.f} MACRO_LIST=${MACRO_LIST:-rtl/pa_macros_sim.f}
export LIMIT=${MUTANT_TIMEOUT:-900}
OUT=$(realpath -m "${BUILD_DIR:-build}/mutants")
export OUT
export TABLE=dv/mutants/mutants.tsv WAIVERS=dv/mutants/waivers.tsv

fail() {
  echo "mutants: error: $*" >&2
  exit 1
}

for tool in make git timeout "$VERILATOR" eqy sby; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
test "$(head -n 1 "$TABLE")" = $'id\tunit\tfile\tline\tclass\told\tnew\ttest' || fail "$TABLE has an unexpected header"
awk -F'\t' '/^[^#]/ && $2 == "" { exit 1 }' "$WAIVERS" || fail "a waiver has no reason"
test "$(grep -c '^M' "$WAIVERS")" -le 2 || fail "more than two waivers"

# ---- One mutant ----
# Prints the id, the outcome and the test. A build error or a wall-clock
# time-out is no kill, and a survivor with a proof in equivalent/ is run
# against the unchanged file, which the copy keeps in original/.
mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 copy=$OUT/$1 code=0 result status
  rm -rf "$copy" && mkdir -p "$copy/original/$(dirname "$file")"
  cp -r rtl dv tools Makefile "$copy/"
  cp "$file" "$copy/original/$file"

  if ! OLD=$old NEW=$new awk -v target="$line" 'NR == target {
         text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text); if (text != ENVIRON["OLD"]) exit 1
         match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]; applied = 1 }
       { print }
       END { if (!applied) exit 1 }' "$file" > "$copy/$file"; then
    echo "$id line-gone $test"
    return
  fi
  if ! (cd "$copy" && "$VERILATOR" --lint-only -Wno-fatal --top-module "$TOP" -f "$RTL_LIST" -f "$MACRO_LIST") \
       > "$copy/build.log" 2>&1; then
    echo "$id no-build $test"
    return
  fi

  timeout "$LIMIT" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$copy" --no-print-directory test \
    TESTS="$test" BUILD_DIR=build TEST_TIMEOUT=$((LIMIT + 60)) > "$copy/make.log" 2>&1 || code=$?
  result=$(cat "$copy/build/test/${test//:/.}/status" 2> /dev/null || echo none)
  case $code:$result in
    124:*) status=time-out ;;
    *:fail) status=killed ;;
    0:pass) status=survived ;;
    *) status=error ;;
  esac

  if [ "$status" = survived ] && [ -f "dv/mutants/equivalent/$id.eqy" ]; then
    (cd "$copy" && TMPDIR=/tmp timeout "$LIMIT" eqy -f -d eqy "dv/mutants/equivalent/$id.eqy") > "$copy/proof.log" 2>&1 \
      && status=equivalent || status=not-equivalent
  elif [ "$status" = survived ] && [ -f "dv/mutants/equivalent/$id.sby" ]; then
    (cd "$copy/dv/mutants/equivalent" && TMPDIR=/tmp timeout "$LIMIT" sby -f "$id.sby") > "$copy/proof.log" 2>&1 \
      && status=equivalent || status=not-equivalent
  fi
  if [ "$status" = survived ] && grep -q "^$id"$'\t' "$WAIVERS"; then
    status=waived
  fi
  echo "$id $status $test"
}
export -f mutant

# ---- Lines since the draw ----
# Edits made since a row was drawn move its line. Reverse blame from the
# commit of the row gives the line's number now, or another commit where
# the line has since changed, and then the line is gone (0).
rm -rf "$OUT" && mkdir -p "$OUT"
head=$(git rev-parse HEAD)
row=1
while IFS=$'\t' read -r id unit file line class old new test; do
  row=$((row + 1))
  drawn=$(git blame --porcelain -L "$row,$row" -- "$TABLE" | cut -d' ' -f1 | head -n 1)
  if [ "$drawn" != "$head" ] && [[ ! $drawn =~ ^0+$ ]]; then
    read -r last now < <(git blame --porcelain --reverse "$drawn..HEAD" -L "$line,$line" -- "$file" | head -n 1 | cut -d' ' -f1,2)
    [ "$last" = "$head" ] && line=$now || line=0
  fi
  printf '%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done < <(tail -n +2 "$TABLE") > "$OUT/jobs"

# ---- Runs ----
xargs -0 -n 6 -P "${MUTANT_JOBS:-$(nproc)}" bash -c 'mutant "$@"' _ < "$OUT/jobs" | sort > "$OUT/results"
column -t "$OUT/results"
rows=$(($(wc -l < "$TABLE") - 1))
passed=$(grep -cE ' (killed|equivalent|waived) ' "$OUT/results" || true)
echo "mutants: $passed of $rows killed, proved equivalent or waived"
test "$passed" -eq "$rows"
