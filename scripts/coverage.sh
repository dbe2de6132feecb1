#!/usr/bin/env bash
# ============================================================================
# coverage.sh : line, branch and cover-point coverage of the RTL
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

export VERILATOR=${VERILATOR:-verilator}
export OUT=${BUILD_DIR:-build}/coverage
export PASS_PATTERN=${PASS_PATTERN:-^TEST( [^ ]+)? PASSED}
SETTINGS=dv/coverage.lcovrc
JOBS=${COVERAGE_JOBS:-$(nproc)}
LCOV=(lcov --rc branch_coverage=1)

for tool in "$VERILATOR" verilator_coverage lcov; do
  command -v "$tool" > /dev/null || { echo "error: $tool not found" >&2; exit 1; }
done
test -f "$SETTINGS" || { echo "error: $SETTINGS is missing" >&2; exit 1; }

# Exclusions are kept in the settings file only
if grep -rn 'coverage_off' rtl/; then
  echo "error: coverage pragma in rtl/" >&2
  exit 1
fi

rm -rf "$OUT" && mkdir -p "$OUT/data"
# The tracker's coverage is not measured yet, so its runs are left out.
make -s --no-print-directory print-tests | grep -Ev '^trk(_[a-z]+)?:' > "$OUT/tests" || true
test -s "$OUT/tests" || { echo "error: no tests are listed" >&2; exit 1; }

# ---- Models ----
# One model for each testbench and build, with that build's parameters
build() {
  local testbench=$1 build=$2 list=dv/unit/$1/tb.f
  shift 2
  [ "$testbench" = top ] && list=dv/tb/tb.f
  "$VERILATOR" --binary --timing --assert --coverage-line --coverage-user --x-initial unique \
    -Wno-fatal --build-jobs 1 --top-module "tb_$testbench" -f "$list" "${@/#/-G}" \
    --Mdir "$OUT/$testbench.$build" -o sim > "$OUT/$testbench.$build.log" 2>&1 \
    || echo "error: build of $testbench.$build failed, see $OUT/$testbench.$build.log"
}

# ---- Runs ----
# Only a passing run leaves coverage data.
run() {
  local entry=$1 testbench test seed build name
  IFS=: read -r testbench test seed build <<< "$entry"
  name=$OUT/data/${entry//:/.}
  if timeout 3600 "$OUT/$testbench.$build/sim" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
       +verilator+rand+reset+2 +verilator+coverage+file+"$name.dat" > "$name.log" 2>&1 \
     && grep -Eq "$PASS_PATTERN" "$name.log"; then
    echo "pass  $entry"
  else
    rm -f "$name.dat"
    echo "error: $entry failed, see $name.log"
  fi
}
export -f build run

awk '{ split($1, field, ":"); $1 = field[1] " " field[4]; print }' "$OUT/tests" | sort -u \
  | xargs -d '\n' -P "$JOBS" -I{} bash -c 'build {}' | tee "$OUT/status"
cut -d' ' -f1 "$OUT/tests" | xargs -P "$JOBS" -I{} bash -c 'run {}' | tee -a "$OUT/status"

# ---- Lines and branches ----
verilator_coverage --write "$OUT/merged.dat" "$OUT"/data/*.dat
verilator_coverage --write-info "$OUT/merged.info" "$OUT/merged.dat"
"${LCOV[@]}" --config-file "$SETTINGS" --add-tracefile "$OUT/merged.info" --output-file "$OUT/rtl.info" > "$OUT/lcov.log"
"${LCOV[@]}" --list "$OUT/rtl.info"
"${LCOV[@]}" --summary "$OUT/rtl.info" --fail-under-lines 90 --fail-under-branches 90 || status=1

# ---- Cover points ----
# A point is counted once over all instances, so the hierarchy field of each
# record is dropped before the counts are summed.
verilator_coverage --filter-type user --write "$OUT/properties.dat" "$OUT/merged.dat"
verilator_coverage --filter-type covergroup --write "$OUT/bins.dat" "$OUT/merged.dat"
awk -F"'" '/^C / { gsub(/\001h\002[^\001]*/, "", $2); count[$2] += $3 }
  END { for (point in count) { total++; if (count[point] == 0) { missed++; print "missed: " point } }
        printf "cover points: %d of %d hit\n", total - missed, total; exit (total == 0 || missed > 0) }' \
  "$OUT/properties.dat" "$OUT/bins.dat" | tr '\001\002' ' =' || status=1

if grep -q '^error' "$OUT/status"; then
  status=1
fi
exit "${status:-0}"
