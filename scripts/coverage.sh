#!/usr/bin/env bash
# ============================================================================
# coverage.sh : line, branch and cover-point coverage of the RTL
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

# ---- Settings ----
VERILATOR=${VERILATOR:-verilator}
VERILATOR_COVERAGE=${VERILATOR_COVERAGE:-verilator_coverage}
PYTHON=${PYTHON:-python3}
BUILD_DIR=${BUILD_DIR:-build}
RTL_LIST=${RTL_LIST:-rtl/pa_rtl.f}
COVERAGE_DIR=${COVERAGE_DIR:-$BUILD_DIR/coverage}
COVERAGE_TESTS=${COVERAGE_TESTS:-}
COVERAGE_JOBS=${COVERAGE_JOBS:-$(nproc)}
COVERAGE_TIMEOUT=${COVERAGE_TIMEOUT:-3600}
EXCLUSIONS=dv/coverage_exclusions.txt
LINE_TARGET=90
BRANCH_TARGET=90

# Testbench warnings are not fatal here, because the lint target judges the
# RTL with -Wall and the testbenches carry width warnings that Verilator
# stops on by default. Each build keeps its warnings in its log.
VERILATOR_FLAGS=(--binary --timing --assert --coverage-line --coverage-user
                 --x-initial unique -Wno-fatal --build-jobs 2)
RUN_FLAGS=(+verilator+rand+reset+2)

fail() {
  echo "coverage: error: $*" >&2
  exit 1
}

for tool in make "$VERILATOR" "$VERILATOR_COVERAGE" "$PYTHON" timeout xargs; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
test -f "$RTL_LIST" || fail "$RTL_LIST is missing"
test -f "$EXCLUSIONS" || fail "$EXCLUSIONS is missing"

# Exclusions live in one file, so no coverage pragma may hide RTL from it.
if grep -rnE 'coverage_(off|on)' rtl/; then
  fail "coverage pragmas found in rtl/, list exclusions in $EXCLUSIONS"
fi

make_value() {
  make -s --no-print-directory -j1 --eval "print-value-$1: ; @printf '%s\n' '\$($1)'" "print-value-$1"
}

PASS_PATTERN=$(make_value PASS_PATTERN)
test -n "$PASS_PATTERN" || fail "the pass pattern of the tests is empty"

# ---- Test selection ----
# COVERAGE_TESTS holds shell patterns matched against TESTBENCH:TEST:SEED:BUILD.
# A bare testbench name selects all of its tests.
mapfile -t listed < <(make -s --no-print-directory -j1 print-tests)
test ${#listed[@]} -gt 0 || fail "no tests are listed"

selected=()
for line in "${listed[@]}"; do
  entry=${line%% *}
  if [ -z "$COVERAGE_TESTS" ]; then
    selected+=("$line")
    continue
  fi
  for pattern in $COVERAGE_TESTS; do
    [[ $pattern == *:* ]] || pattern="$pattern:*"
    # shellcheck disable=SC2053
    if [[ $entry == $pattern ]]; then
      selected+=("$line")
      break
    fi
  done
done
test ${#selected[@]} -gt 0 || fail "COVERAGE_TESTS='$COVERAGE_TESTS' selects no listed test"

if [ -z "$COVERAGE_TESTS" ]; then
  scope=full
else
  scope=subset
fi

rm -rf "$COVERAGE_DIR"
mkdir -p "$COVERAGE_DIR/model" "$COVERAGE_DIR/run"
printf '%s\n' "${selected[@]}" > "$COVERAGE_DIR/tests.txt"
echo "coverage: ${#selected[@]} of ${#listed[@]} listed tests ($scope run), $COVERAGE_JOBS jobs"

# ---- Builds ----
# One model per testbench and build, with that build's parameters.
build_model() {
  local testbench=$1 build=$2
  shift 2
  local model=$COVERAGE_DIR/model/$testbench.$build
  local list top
  if [ "$testbench" = top ]; then
    list=dv/tb/tb.f
  else
    list=dv/unit/$testbench/tb.f
  fi
  top=tb_$testbench
  mkdir -p "$model"
  if [ ! -f "$list" ]; then
    echo "error: $list is missing" > "$model/build.log"
  elif "$VERILATOR" "${VERILATOR_FLAGS[@]}" --top-module "$top" -f "$list" \
      "${@/#/-G}" --Mdir "$model" -o sim > "$model/build.log" 2>&1 && [ -x "$model/sim" ]; then
    echo "built   $testbench.$build ($(grep -c '^%Warning' "$model/build.log" || true) warnings)"
    return 0
  fi
  echo "FAILED  build of $testbench.$build, see $model/build.log"
  return 1
}

# ---- Runs ----
run_test() {
  local entry=$1
  local testbench test seed build
  IFS=: read -r testbench test seed build <<< "$entry"
  local model=$COVERAGE_DIR/model/$testbench.$build
  local run=$COVERAGE_DIR/run/$testbench.$test.$seed.$build
  mkdir -p "$run"
  if timeout "$COVERAGE_TIMEOUT" "$model/sim" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
      "${RUN_FLAGS[@]}" +verilator+coverage+file+"$run/coverage.dat" > "$run/sim.log" 2>&1 \
      && grep -Eq "$PASS_PATTERN" "$run/sim.log" && [ -s "$run/coverage.dat" ]; then
    echo pass > "$run/status"
  else
    echo fail > "$run/status"
  fi
  echo "$(cat "$run/status")    $entry"
}

export COVERAGE_DIR VERILATOR COVERAGE_TIMEOUT PASS_PATTERN
export -f build_model run_test
export VERILATOR_FLAGS_TEXT="${VERILATOR_FLAGS[*]}" RUN_FLAGS_TEXT="${RUN_FLAGS[*]}"

# Arrays do not pass through the environment, so the workers split the text.
# Each job is one input line, because xargs joins a line that ends in a blank
# to the next.
worker_prelude='read -r -a VERILATOR_FLAGS <<< "$VERILATOR_FLAGS_TEXT"; read -r -a RUN_FLAGS <<< "$RUN_FLAGS_TEXT";'

echo "coverage: building with $VERILATOR ${VERILATOR_FLAGS[*]}"
build_failed=0
for line in "${selected[@]}"; do
  read -r entry parameters <<< "$line"
  IFS=: read -r testbench _ _ build <<< "$entry"
  echo "$testbench $build $parameters"
done | sort -u | xargs -d '\n' -n 1 -P "$COVERAGE_JOBS" bash -c "$worker_prelude"' read -r -a job <<< "$1"; build_model "${job[@]}"' build_model \
  || build_failed=1

echo "coverage: running with ${RUN_FLAGS[*]} +TEST +SEED +verilator+seed"
for line in "${selected[@]}"; do
  entry=${line%% *}
  IFS=: read -r testbench _ _ build <<< "$entry"
  if [ -x "$COVERAGE_DIR/model/$testbench.$build/sim" ]; then
    echo "$entry"
  else
    mkdir -p "$COVERAGE_DIR/run/${entry//:/.}"
    echo fail > "$COVERAGE_DIR/run/${entry//:/.}/status"
    echo "fail    $entry (no model)"
  fi
done | xargs -d '\n' -n 1 -P "$COVERAGE_JOBS" bash -c "$worker_prelude"' run_test "$1"' run_test

# ---- Merge ----
passed=()
failed=()
for line in "${selected[@]}"; do
  entry=${line%% *}
  run=$COVERAGE_DIR/run/${entry//:/.}
  if [ "$(cat "$run/status" 2> /dev/null)" = pass ]; then
    passed+=("$run/coverage.dat")
  else
    failed+=("$entry")
  fi
done
echo "coverage: ${#passed[@]} runs passed, ${#failed[@]} failed"
for entry in "${failed[@]}"; do
  echo "  failed: $entry, see $COVERAGE_DIR/run/${entry//:/.}/sim.log"
done
test ${#passed[@]} -gt 0 || fail "no run passed, nothing to merge"

# Only passing runs are merged, so a failing test adds no coverage.
"$VERILATOR_COVERAGE" --write "$COVERAGE_DIR/merged.dat" "${passed[@]}" \
  > "$COVERAGE_DIR/merge.log" 2>&1 || fail "merge failed, see $COVERAGE_DIR/merge.log"
"$VERILATOR_COVERAGE" --write-info "$COVERAGE_DIR/merged.info" "$COVERAGE_DIR/merged.dat" \
  >> "$COVERAGE_DIR/merge.log" 2>&1 || fail "lcov export failed, see $COVERAGE_DIR/merge.log"
"$VERILATOR_COVERAGE" --annotate "$COVERAGE_DIR/annotate" --annotate-min 1 "$COVERAGE_DIR/merged.dat" \
  >> "$COVERAGE_DIR/merge.log" 2>&1 || fail "annotation failed, see $COVERAGE_DIR/merge.log"

# ---- Report ----
report_status=0
"$PYTHON" - "$COVERAGE_DIR" "$RTL_LIST" "$EXCLUSIONS" "$scope" "$LINE_TARGET" "$BRANCH_TARGET" <<'PYTHON' \
  | tee "$COVERAGE_DIR/report.txt" || report_status=$?
import collections
import glob
import os
import re
import sys

coverage_dir, rtl_list, exclusion_file, scope, line_target, branch_target = sys.argv[1:]
line_target = float(line_target)
branch_target = float(branch_target)
problems = []


def is_design(path):
    return path.startswith("rtl/") and not path.startswith("rtl/macros/")


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ---- Points of the merged data ----
points = []
with open(os.path.join(coverage_dir, "merged.dat")) as data:
    for text in data:
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if item)
        fields["count"] = int(count)
        points.append(fields)

# ---- Sources read by the models ----
compiled = set()
for listing in glob.glob(os.path.join(coverage_dir, "model", "*", "*__verFiles.dat")):
    with open(listing) as files:
        for text in files:
            match = re.match(r'^S\s.*"([^"]+)"\s*$', text)
            if match:
                compiled.add(match.group(1))

design_files = set()
with open(rtl_list) as listing:
    for text in listing:
        text = re.sub(r"(//|#).*", "", text).strip()
        if text and not text.startswith(("-", "+")) and is_design(text):
            design_files.add(text)
design_files |= {path for path in compiled if is_design(path)}

# ---- Exclusions ----
exclusions = []
with open(exclusion_file) as listing:
    for number, text in enumerate(listing, 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^(\S+)\s+(\d+)(?:-(\d+)|:(\w+))?\s+(\S.*)$", text)
        if not match:
            problems.append(f"{exclusion_file}:{number}: unparsed line")
            continue
        path, first, last, comment, reason = match.groups()
        first = int(first)
        last = int(last) if last else first
        exclusions.append(dict(path=path, first=first, last=last, comment=comment,
                               reason=reason, where=number, lines=0, branches=0))


def excluded(path, line, comment, kind):
    for rule in exclusions:
        if rule["path"] != path or not rule["first"] <= line <= rule["last"]:
            continue
        if rule["comment"] and (kind == "line" or rule["comment"] != comment):
            continue
        rule["lines" if kind == "line" else "branches"] += 1
        return True
    return False


# ---- Lines and branches ----
# Verilator puts the statements of an if or else arm in the arm's branch
# point and in no line point, so lines come from both kinds. A line counts
# once, hit when any point that spans it was hit in any instance, as in the
# lcov export. A branch arm is an if or else arm, a ?: arm or a case item.
line_counts = collections.defaultdict(dict)
branch_counts = collections.defaultdict(dict)
for point in points:
    path = point.get("f", "")
    kind = point.get("t")
    if not is_design(path) or kind not in ("line", "branch"):
        continue
    comment = point.get("o", "")
    for line in line_set(point.get("S") or point["l"]):
        old = line_counts[path].get(line, 0)
        line_counts[path][line] = max(old, point["count"])
    if kind == "branch" or comment == "case":
        key = (int(point["l"]), int(point.get("n", 0)), comment)
        branch_counts[path][key] = branch_counts[path].get(key, 0) + point["count"]

for path in list(line_counts):
    for line in sorted(line_counts[path]):
        if excluded(path, line, None, "line"):
            del line_counts[path][line]
for path in list(branch_counts):
    for key in sorted(branch_counts[path]):
        if excluded(path, key[0], key[2], "branch"):
            del branch_counts[path][key]

print()
print("Lines are the source lines spanned by Verilator's line and branch points.")
print("Branch arms are its branch points (if and else arms, ?: arms) and its")
print("case-item line points. The lcov export lists every point of a line with")
print("more than one point as a branch, line blocks included, so its branch")
print("totals are not used.")
print()
print("Exclusions")
if not exclusions:
    print("  none")
for rule in exclusions:
    span = str(rule["first"]) if rule["first"] == rule["last"] else f"{rule['first']}-{rule['last']}"
    if rule["comment"]:
        span += ":" + rule["comment"]
    print(f"  {rule['path']} {span}: {rule['lines']} lines, {rule['branches']} branch arms removed")
    print(f"      {rule['reason']}")
    if rule["lines"] + rule["branches"] == 0:
        message = f"{exclusion_file}:{rule['where']}: exclusion matches no point"
        if scope == "full":
            problems.append(message)
        else:
            print(f"  note: {message} in this subset")

print()
print(f"{'File':44s} {'Lines':>15s} {'%':>6s} {'Branches':>15s} {'%':>6s}")
total = [0, 0, 0, 0]
not_measured = []
for path in sorted(design_files):
    lines = line_counts.get(path, {})
    branches = branch_counts.get(path, {})
    if path not in compiled:
        not_measured.append(path)
        if scope == "full":
            print(f"{path:44s} {'not in any built testbench':>44s}")
        continue
    counts = [sum(1 for c in lines.values() if c), len(lines),
              sum(1 for c in branches.values() if c), len(branches)]
    if counts[1] + counts[3] == 0:
        print(f"{path:44s} {'no statements':>44s}")
        continue
    total = [a + b for a, b in zip(total, counts)]
    print(f"{path:44s} {counts[0]:>7d}/{counts[1]:<7d} {percent(counts[0], counts[1]):6.1f}"
          f" {counts[2]:>7d}/{counts[3]:<7d} {percent(counts[2], counts[3]):6.1f}")
line_percent = percent(total[0], total[1])
branch_percent = percent(total[2], total[3])
print(f"{'Total':44s} {total[0]:>7d}/{total[1]:<7d} {line_percent:6.1f}"
      f" {total[2]:>7d}/{total[3]:<7d} {branch_percent:6.1f}")
print(f"{'Required':44s} {'':>15s} {line_target:6.1f} {'':>15s} {branch_target:6.1f}")

if line_percent < line_target:
    problems.append(f"line coverage {line_percent:.1f}% is below {line_target:.0f}%")
if branch_percent < branch_target:
    problems.append(f"branch coverage {branch_percent:.1f}% is below {branch_target:.0f}%")
if not_measured:
    message = f"{len(not_measured)} design files are in no built testbench"
    if scope == "full":
        problems.append(message)
    else:
        print(f"note: {message} (subset run)")

print()
print("Uncovered lines and branch arms")
for path in sorted(design_files & compiled):
    missed_lines = [line for line, count in line_counts.get(path, {}).items() if not count]
    missed_branches = sorted(key for key, count in branch_counts.get(path, {}).items() if not count)
    if not missed_lines and not missed_branches:
        continue
    print(f"  {path}")
    if missed_lines:
        print(f"    lines: {ranges(missed_lines)}")
    if missed_branches:
        print("    arms:  " + ", ".join(f"{line}:{comment}" for line, _, comment in missed_branches))

# ---- Cover points ----
# The test plan's cover points are the cover property statements in dv/sva/
# and the bins of the covergroups in dv/. Their counts come from the data
# file, because get_coverage() returns 0 in Verilator.
cover_statements = []
covergroups = []
for path in sorted(glob.glob("dv/**/*.sv", recursive=True) + glob.glob("dv/**/*.svh", recursive=True)):
    with open(path) as source:
        text = source.read()
    text = re.sub(r"/\*.*?\*/", lambda m: re.sub(r"[^\n]", " ", m.group(0)), text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    if path.startswith("dv/sva/"):
        for match in re.finditer(r"(?:\b(\w+)\s*:\s*)?\bcover\s+property\b", text):
            first = text.count("\n", 0, match.start()) + 1
            last = text.count("\n", 0, match.end()) + 1
            cover_statements.append((path, first, last, match.group(1) or "unnamed"))
    for match in re.finditer(r"\bcovergroup\s+(\w+)", text):
        covergroups.append((path, text.count("\n", 0, match.start()) + 1, match.group(1)))

user_counts = collections.defaultdict(int)
user_seen = set()
for point in points:
    if point.get("t") == "user":
        key = (point.get("f"), int(point["l"]))
        user_counts[key] += point["count"]
        user_seen.add(key)
bin_counts = collections.defaultdict(lambda: collections.defaultdict(int))
for point in points:
    if point.get("t") == "covergroup":
        group = point.get("page", "").split("/", 1)[-1]
        name = point.get("h", "").split(".", 1)[-1]
        bin_counts[(point.get("f"), group)][name] += point["count"]

print()
print("Cover points")
missed = []
for path, first, last, label in cover_statements:
    if path not in compiled:
        if scope == "full":
            print(f"  {'-':>10s}  {path}:{last} {label} (file in no built testbench)")
            missed.append(f"{path}:{last} {label} (not built)")
        continue
    keys = [(path, line) for line in range(first, last + 1) if (path, line) in user_seen]
    if not keys:
        print(f"  {'no data':>10s}  {path}:{last} {label}")
        missed.append(f"{path}:{last} {label} (no data point)")
        continue
    count = sum(user_counts[key] for key in keys)
    print(f"  {count:>10d}  {path}:{last} {label}")
    if not count:
        missed.append(f"{path}:{last} {label}")
for path, line, group in covergroups:
    bins = bin_counts.get((path, group))
    if path not in compiled:
        if scope == "full":
            print(f"  {'-':>10s}  {path}:{line} covergroup {group} (file in no built testbench)")
            missed.append(f"{path}:{line} covergroup {group} (not built)")
        continue
    if not bins:
        print(f"  {'no data':>10s}  {path}:{line} covergroup {group}")
        missed.append(f"{path}:{line} covergroup {group} (no data point)")
        continue
    for name, count in sorted(bins.items()):
        print(f"  {count:>10d}  {path}:{line} {group}.{name}")
        if not count:
            missed.append(f"{path}:{line} {group}.{name}")
if not cover_statements and not covergroups:
    problems.append("no cover points found in dv/")
elif scope == "subset":
    print("  (cover points of testbenches outside the subset are not listed)")
if missed:
    print()
    print("Cover points never hit")
    for item in missed:
        print(f"  {item}")
    problems.append(f"{len(missed)} cover points never hit")

print()
for problem in problems:
    print(f"coverage: FAIL: {problem}")
if problems:
    sys.exit(1)
print(f"coverage: PASS, lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
PYTHON

# ---- Verdict ----
status=0
if [ $build_failed -ne 0 ]; then
  echo "coverage: FAIL: a model did not build"
  status=1
fi
if [ ${#failed[@]} -gt 0 ]; then
  echo "coverage: FAIL: ${#failed[@]} runs failed, their coverage is not merged"
  status=1
fi
if [ "$report_status" -ne 0 ]; then
  status=1
fi
echo "coverage: report in $COVERAGE_DIR/report.txt, annotated sources in $COVERAGE_DIR/annotate"
exit $status
