#!/usr/bin/env bash
# ============================================================================
# coverage.sh : line, branch and cover-point coverage of the RTL
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

export VERILATOR=${VERILATOR:-verilator}
export OUT=${BUILD_DIR:-build}/coverage
export PASS_PATTERN=${PASS_PATTERN:-^TEST( [^ ]+)? PASSED}
export TIMEFORMAT="%U %S"
SETTINGS=dv/coverage.lcovrc
JOBS=${COVERAGE_JOBS:-$(nproc)}
LCOV=(lcov --rc branch_coverage=1 --config-file "$SETTINGS")
FAIL_UNDER=(--fail-under-lines 90 --fail-under-branches 90)

for tool in "$VERILATOR" verilator_coverage lcov; do
  command -v "$tool" > /dev/null || { echo "error: $tool not found" >&2; exit 1; }
done
test -f "$SETTINGS" || { echo "error: $SETTINGS is missing" >&2; exit 1; }

# CPU seconds of a step, user and system
cpu_seconds() {
  awk -v user="$1" -v kernel="$2" 'BEGIN { printf "%.1f", user + kernel }'
}

# ---- Models ----
# One model for each testbench and build, with that build's parameters
build() {
  local testbench=$1 build=$2 list seconds
  shift 2
  case $testbench in
    top) list=dv/tb/tb.f ;;
    trk) list=dv/trk/tb/tb.f ;;
    trk_*) list=dv/trk/unit/${testbench#trk_}/tb.f ;;
    *) list=dv/unit/$testbench/tb.f ;;
  esac
  rm -rf "${OUT:?}/$testbench.$build" && mkdir -p "$OUT/data"
  if seconds=$( { time "$VERILATOR" --binary --timing --assert --coverage-line --coverage-user \
         --x-initial unique -Wno-fatal --build-jobs 1 --top-module "tb_$testbench" \
         -f "$list" "${@/#/-G}" --Mdir "$OUT/$testbench.$build" -o sim \
         > "$OUT/$testbench.$build.log" 2>&1; } 2>&1 ); then
    echo "built $testbench.$build $(cpu_seconds $seconds) s"
  else
    echo "error: build of $testbench.$build failed, see $OUT/$testbench.$build.log"
  fi | tee "$OUT/$testbench.$build.status"
}

# ---- Runs ----
# Only a passing run leaves coverage data.
run() {
  local entry=$1 testbench test seed build name seconds
  IFS=: read -r testbench test seed build <<< "$entry"
  name=$OUT/data/${entry//:/.}
  if seconds=$( { time timeout 3600 "$OUT/$testbench.$build/sim" +TEST="$test" +SEED="$seed" \
         +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+coverage+file+"$name.dat" \
         > "$name.log" 2>&1; } 2>&1 ) && grep -Eq "$PASS_PATTERN" "$name.log"; then
    echo "pass  $entry $(cpu_seconds $seconds) s"
  else
    rm -f "$name.dat"
    echo "error: $entry failed, see $name.log"
  fi | tee "$name.status"
}
export -f cpu_seconds build run

# ---- Steps ----
# build TESTBENCH BUILD [PARAMETER...], run ENTRY and report, which make runs
# as jobs of their own. Each build and run clears its own files, and the
# report reads only the runs that are listed now. With no step the folder is
# cleared and all of them run in turn, the builds and runs COVERAGE_JOBS at a
# time.
list_tests() {
  # Exclusions are kept in the settings file only
  if grep -rn 'coverage_off' rtl/; then
    echo "error: coverage pragma in rtl/" >&2
    exit 1
  fi
  mkdir -p "$OUT/data"
  # make passes the tests that coverage leaves out in COVERAGE_SKIP
  make -s --no-print-directory print-tests \
    | awk -v skip="${COVERAGE_SKIP:-}" 'BEGIN { split(skip, entries, " "); for (i in entries) left[entries[i]] = 1 }
        !($1 in left)' > "$OUT/tests"
  test -s "$OUT/tests" || { echo "error: no tests are listed" >&2; exit 1; }
}

# The tracker's models and runs are listed first, because they take longest.
tracker_first() {
  awk '/^trk/ { print; next } { rest[++n] = $0 } END { for (i = 1; i <= n; i++) print rest[i] }'
}

case ${1:-all} in
  build)
    shift
    build "$@"
    exit 0
    ;;
  run)
    run "${2:?run needs a test entry}"
    exit 0
    ;;
  report)
    list_tests
    ;;
  all)
    rm -rf "$OUT"
    list_tests
    awk '{ split($1, field, ":"); $1 = field[1] " " field[4]; print }' "$OUT/tests" | sort -u | tracker_first \
      | xargs -d '\n' -P "$JOBS" -I{} bash -c 'build {}'
    cut -d' ' -f1 "$OUT/tests" | tracker_first \
      | xargs -P "$JOBS" -I{} bash -c 'run {}'
    ;;
  *)
    echo "error: unknown step $1 (prepare, build, run or report)" >&2
    exit 1
    ;;
esac

# ---- Report ----
# Every model and every run of the list must have left its status line.
{
  awk '{ split($1, field, ":"); print field[1] "." field[4] }' "$OUT/tests" | sort -u \
    | while read -r model; do
        if [ -s "$OUT/$model.status" ]; then cat "$OUT/$model.status"; else echo "error: no build of $model"; fi
      done
  cut -d' ' -f1 "$OUT/tests" | while read -r entry; do
    if [ -s "$OUT/data/${entry//:/.}.status" ]; then cat "$OUT/data/${entry//:/.}.status"; else echo "error: no run of $entry"; fi
  done
  for entry in ${COVERAGE_SKIP:-}; do
    echo "skip  $entry, left out by COVERAGE_SKIP"
  done
} > "$OUT/status"
grep -E '^(error|skip)' "$OUT/status" || true

# ---- CPU time ----
awk '$1 == "built" || $1 == "pass" { block = ($2 ~ /^trk/) ? "tracker" : "acquisition"
       step = ($1 == "built") ? "builds" : "runs"; seconds[block " " step] += $3 }
     END { for (key in seconds) printf "cpu time: %s %.0f s\n", key, seconds[key] }' \
  "$OUT/status" | sort | tee "$OUT/cpu_time"

# ---- Lines and branches ----
# The acquisition engine is measured on rtl/ outside rtl/trk/, which holds
# the modules that the two blocks share, and the tracker on rtl/trk/. The
# settings file is read only with the export, because lcov adds its include
# patterns to those of --extract.
mapfile -t data < <(cut -d' ' -f1 "$OUT/tests" | tr ':' '.' | sed "s,^,$OUT/data/,; s,\$,.dat," \
  | while read -r file; do if [ -f "$file" ]; then echo "$file"; fi; done)
verilator_coverage --write "$OUT/merged.dat" "${data[@]}"
verilator_coverage --write-info "$OUT/merged.info" "$OUT/merged.dat"
"${LCOV[@]}" --add-tracefile "$OUT/merged.info" --output-file "$OUT/rtl.info" > "$OUT/lcov.log"
lcov --rc branch_coverage=1 --remove "$OUT/rtl.info" 'rtl/trk/*' --output-file "$OUT/acq.info" >> "$OUT/lcov.log"
lcov --rc branch_coverage=1 --extract "$OUT/rtl.info" 'rtl/trk/*' --output-file "$OUT/trk.info" >> "$OUT/lcov.log"
lcov --rc branch_coverage=1 --list "$OUT/rtl.info"
for block in acq trk; do
  echo "summary of $block"
  lcov --rc branch_coverage=1 --summary "$OUT/$block.info" "${FAIL_UNDER[@]}" || status=1
done

# ---- Cover points ----
# A point is counted once over all instances, so the hierarchy field of each
# record and the parameter suffix of its module are dropped before the counts
# are summed. Points of the tracker's testbenches and checkers are counted
# apart from those of the acquisition engine.
verilator_coverage --filter-type user --write "$OUT/properties.dat" "$OUT/merged.dat"
verilator_coverage --filter-type covergroup --write "$OUT/bins.dat" "$OUT/merged.dat"
awk -F"'" '/^C / { gsub(/\001h\002[^\001]*/, "", $2); gsub(/__G[0-9]+\001/, "\001", $2); count[$2] += $3 }
  END { for (point in count) {
          block = (point ~ /\001f\002dv\/trk\//) ? "trk" : "acq"
          total[block]++
          if (count[point] == 0) { missed[block]++; print "missed: " point } }
        for (block in total)
          printf "cover points of %s: %d of %d hit\n", block, total[block] - missed[block], total[block]
        exit (total["acq"] == 0 || total["trk"] == 0 || missed["acq"] + missed["trk"] > 0) }' \
  "$OUT/properties.dat" "$OUT/bins.dat" | tr '\001\002' ' =' || status=1

if grep -q '^error' "$OUT/status"; then
  status=1
fi
exit "${status:-0}"
