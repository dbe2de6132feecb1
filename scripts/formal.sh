#!/usr/bin/env bash
# ============================================================================
# formal.sh : run the SymbiYosys proofs and summarize them
# ============================================================================
set -uo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/.."

# Yosys's abc can hang under a long TMPDIR.
export TMPDIR=/tmp

BUILD_DIR=${BUILD_DIR:-build}
WORK_DIR=$BUILD_DIR/formal
PROOF_TIMEOUT=${PROOF_TIMEOUT:-300}

# ---- Tools and inputs ----
for tool in sby yosys; do
  command -v "$tool" > /dev/null || { echo "error: $tool not found" >&2; exit 1; }
done

shopt -s nullglob
proofs=(formal/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "error: no proofs in formal/" >&2
  exit 1
fi

mkdir -p "$WORK_DIR"

# Value of KEY in section SECTION of a .sby file
sby_option() {
  awk -v section="[$2]" -v key="$3" '
    /^\[/ { inside = ($1 == section); next }
    inside && $1 == key { print $2; exit }' "$1"
}

# First line of the engines section
sby_engine() {
  awk '/^\[/ { inside = ($1 == "[engines]"); next }
       inside && NF { print; exit }' "$1"
}

# ---- Proofs ----
# A proof passes only when SymbiYosys reports PASS. A failure, an error, an
# undecided induction or a time-out fails it.
failed=0
printf '%-26s %-18s %-12s %s\n' proof engine depth result

for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  mode=$(sby_option "$sby_file" options mode)
  depth=$(sby_option "$sby_file" options depth)
  engine=$(sby_engine "$sby_file")
  log=$WORK_DIR/$name.log

  case $mode in
    prove) bound=unbounded ;;
    bmc)   bound="depth ${depth:-20}" ;;
    *)     bound="mode ${mode:-none}" ;;
  esac

  rm -rf "${WORK_DIR:?}/$name"
  timeout "$PROOF_TIMEOUT" sby -f -d "$WORK_DIR/$name" "$sby_file" > "$log" 2>&1
  code=$?
  status=$(awk '{ print $1; exit }' "$WORK_DIR/$name/status" 2> /dev/null)

  if [ "$code" -eq 124 ]; then
    result="FAIL (time-out after ${PROOF_TIMEOUT} s)"
  elif [ "$mode" != prove ] && [ "$mode" != bmc ]; then
    result="FAIL (unsupported mode)"
  elif [ "$status" = PASS ] && [ "$code" -eq 0 ]; then
    result=PASS
  elif [ "$status" = FAIL ]; then
    result=FAIL
  elif [ "$status" = UNKNOWN ]; then
    result="FAIL (undecided)"
  else
    result="FAIL (${status:-no status})"
  fi

  printf '%-26s %-18s %-12s %s\n' "$name" "$engine" "$bound" "$result"

  if [ "$result" != PASS ]; then
    failed=$((failed + 1))
    echo "  log: $log"
    grep -E 'counterexample trace|failed assertion' "$log" | sed -e 's/^.*summary: */  /'
  fi
done

echo "${#proofs[@]} proofs, $failed failed"
test "$failed" -eq 0
