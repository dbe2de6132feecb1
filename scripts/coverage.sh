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
export MODEL_CONFIG=dv/coverage.vlt
JOBS=${COVERAGE_JOBS:-$(nproc)}
LCOV=(lcov --rc branch_coverage=1 --config-file "$SETTINGS")
FAIL_UNDER=(--fail-under-lines 90 --fail-under-branches 90)

# ---- Blocks ----
# Each row is a block with its own RTL folder and its own dv folder, which
# holds its testbenches (BLOCK and BLOCK_UNIT) and bound checkers. The
# acquisition engine takes the rest of rtl/, with the modules that the blocks
# share, and the rest of dv/.
#           block   RTL folder   dv folder
BLOCKS=(
  "trk      rtl/trk      dv/trk"
  "mit      rtl/mit      dv/mit"
)
export MAIN_BLOCK=acq
export BLOCK_NAMES="$MAIN_BLOCK" BLOCK_DV=""
for row in "${BLOCKS[@]}"; do
  read -r name _ dv <<< "$row"
  BLOCK_NAMES+=" $name"
  BLOCK_DV+=" $name=$dv"
done

for tool in "$VERILATOR" verilator_coverage lcov; do
  command -v "$tool" > /dev/null || { echo "error: $tool not found" >&2; exit 1; }
done
for file in "$SETTINGS" "$MODEL_CONFIG"; do
  test -f "$file" || { echo "error: $file is missing" >&2; exit 1; }
done

# CPU seconds of a step, user and system
cpu_seconds() {
  awk -v user="$1" -v kernel="$2" 'BEGIN { printf "%.1f", user + kernel }'
}

# ---- Models ----
# One model for each testbench and build, with that build's parameters. The
# configuration file turns off line coverage of the testbench and checkers,
# whose cover points and covergroups still count. Verilator's run-time
# library is compiled with -O2, which inlines its checks of the assertion
# controls, about a quarter of a tracker run at its default of -Os.
#
# The testbenches below run for a few seconds in all, so their models are
# compiled without optimization, which halves the build and makes the runs
# about five times slower. The others are compiled with -O1.
export UNOPTIMIZED="ctrl_regs fft index_counter mf trk_comb"

# The run-time library is compiled with the same options for every model,
# so the first model that is built leaves its objects for the others. They
# are kept apart for each Verilator and compiler version.
RUNTIME=$OUT/runtime/$( { "$VERILATOR" --version; c++ --version; } | cksum | cut -d' ' -f1)
export RUNTIME

model() {
  local testbench=$1 build=$2 list=$3 level=$4 folder=$OUT/$1.$2
  shift 4
  "$VERILATOR" --main --exe --timing --assert --coverage-line --coverage-user \
    --x-initial unique -Wno-fatal --top-module "tb_$testbench" "$MODEL_CONFIG" \
    -f "$list" "${@/#/-G}" --Mdir "$folder" -o sim || return 1
  if [ -d "$RUNTIME" ]; then
    cp "$RUNTIME"/*.o "$folder"/
  fi
  make -C "$folder" -f "Vtb_$testbench.mk" OPT_FAST="$level" OPT_GLOBAL=-O2 || return 1
  if [ ! -d "$RUNTIME" ]; then
    mkdir -p "$RUNTIME.$$" && cp "$folder"/verilated*.o "$RUNTIME.$$"/
    mv -T "$RUNTIME.$$" "$RUNTIME" 2> /dev/null || rm -rf "$RUNTIME.$$"
  fi
}

build() {
  local testbench=$1 build=$2 level=-O1 seconds
  if [[ " $UNOPTIMIZED " == *" $testbench "* ]]; then
    level=-O0
  fi
  rm -rf "${OUT:?}/$testbench.$build" && mkdir -p "$OUT/data"
  if seconds=$( { time model "$testbench" "$build" "$3" "$level" "${@:4}" \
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
export -f cpu_seconds model build run

# ---- Steps ----
# build TESTBENCH BUILD FILE_LIST [PARAMETER...], run ENTRY and report, which make runs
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
  make -s --no-print-directory print-coverage-tests > "$OUT/tests"
  test -s "$OUT/tests" || { echo "error: no tests are listed" >&2; exit 1; }
}

# Block of a testbench or of a test entry
block_of() {
  awk -v names="$BLOCK_NAMES" -v main="$MAIN_BLOCK" \
    'BEGIN { count = split(names, name, " ") }
     { split($1, field, /[:.]/); testbench = field[1]; block = main
       for (i = 2; i <= count; i++)
         if (testbench == name[i] || index(testbench, name[i] "_") == 1) block = name[i]
       print block }'
}

# The models and runs of the blocks other than the acquisition engine are
# listed first, because they take longest.
blocks_first() {
  awk -v names="$BLOCK_NAMES" \
    'BEGIN { count = split(names, name, " ") }
     { split($1, field, /[: ]/); first = 0
       for (i = 2; i <= count; i++)
         if (field[1] == name[i] || index(field[1], name[i] "_") == 1) first = 1
       if (first) print; else rest[++n] = $0 }
     END { for (i = 1; i <= n; i++) print rest[i] }'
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
    awk '{ split($1, field, ":"); $1 = field[1] " " field[4]; print }' "$OUT/tests" | sort -u | blocks_first \
      | xargs -d '\n' -P "$JOBS" -I{} bash -c 'build {}'
    cut -d' ' -f1 "$OUT/tests" | blocks_first \
      | xargs -P "$JOBS" -I{} bash -c 'run {}'
    ;;
  *)
    echo "error: unknown step $1 (build, run or report)" >&2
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
echo "coverage runs: $(cut -d' ' -f1 "$OUT/tests" | wc -l) of $(make -s --no-print-directory print-tests | wc -l) listed tests"

# ---- CPU time ----
awk '$1 == "built" || $1 == "pass" { print $2, $1, $3 }' "$OUT/status" \
  | paste -d' ' - <(awk '$1 == "built" || $1 == "pass" { print $2 }' "$OUT/status" | block_of) \
  | awk '{ step = ($2 == "built") ? "builds" : "runs"; seconds[$4 " " step] += $3; total += $3 }
         END { for (key in seconds) printf "cpu time: %s %.0f s\n", key, seconds[key] | "sort"
               close("sort")
               printf "cpu time: all %.0f s\n", total }' \
  | tee "$OUT/cpu_time"

# ---- Lines and branches ----
# Each block is measured on its own RTL folder and the acquisition engine on
# the rest of rtl/. The settings file is read only with the export, because
# lcov adds its include patterns to those of --extract.
mapfile -t data < <(cut -d' ' -f1 "$OUT/tests" | tr ':' '.' | sed "s,^,$OUT/data/,; s,\$,.dat," \
  | while read -r file; do if [ -f "$file" ]; then echo "$file"; fi; done)
test "${#data[@]}" -gt 0 || { echo "error: no coverage data" >&2; exit 1; }
verilator_coverage --write "$OUT/merged.dat" "${data[@]}"
verilator_coverage --write-info "$OUT/merged.info" "$OUT/merged.dat"
"${LCOV[@]}" --add-tracefile "$OUT/merged.info" --output-file "$OUT/rtl.info" > "$OUT/lcov.log"
block_folders=()
for row in "${BLOCKS[@]}"; do
  read -r name rtl _ <<< "$row"
  block_folders+=("$rtl/*")
  lcov --rc branch_coverage=1 --extract "$OUT/rtl.info" "$rtl/*" --output-file "$OUT/$name.info" >> "$OUT/lcov.log"
done
lcov --rc branch_coverage=1 --remove "$OUT/rtl.info" "${block_folders[@]}" \
  --output-file "$OUT/$MAIN_BLOCK.info" >> "$OUT/lcov.log"
lcov --rc branch_coverage=1 --list "$OUT/rtl.info"
for block in $BLOCK_NAMES; do
  echo "summary of $block"
  lcov --rc branch_coverage=1 --summary "$OUT/$block.info" "${FAIL_UNDER[@]}" || status=1
done

# ---- Cover points ----
# A point is counted once over all instances, so the hierarchy field of each
# record and the parameter suffix of its module are dropped before the counts
# are summed. Points are counted by block, from the dv folder of their source.
verilator_coverage --filter-type user --write "$OUT/properties.dat" "$OUT/merged.dat"
verilator_coverage --filter-type covergroup --write "$OUT/bins.dat" "$OUT/merged.dat"
awk -F"'" -v names="$BLOCK_NAMES" -v folders="$BLOCK_DV" -v main="$MAIN_BLOCK" '
  BEGIN { count = split(folders, pair, " ")
          for (i = 1; i <= count; i++) { split(pair[i], part, "="); folder[part[1]] = part[2] } }
  /^C / { gsub(/\001h\002[^\001]*/, "", $2); gsub(/__G[0-9]+\001/, "\001", $2); hits[$2] += $3 }
  END { for (point in hits) {
          block = main
          for (key in folder) if (index(point, "\001f\002" folder[key] "/") > 0) block = key
          total[block]++
          if (hits[point] == 0) { missed[block]++; print "missed: " point } }
        failed = 0
        count = split(names, name, " ")
        for (i = 1; i <= count; i++) {
          printf "cover points of %s: %d of %d hit\n", name[i], total[name[i]] - missed[name[i]], total[name[i]]
          if (total[name[i]] == 0 || missed[name[i]] > 0) failed = 1 }
        exit failed }' \
  "$OUT/properties.dat" "$OUT/bins.dat" | tr '\001\002' ' =' || status=1

if grep -q '^error' "$OUT/status"; then
  status=1
fi
exit "${status:-0}"
