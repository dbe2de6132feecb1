#!/usr/bin/env bash
# ============================================================================
# formal.sh : run and report the SymbiYosys proofs of formal/
# ============================================================================
set -euo pipefail
export TIMEFORMAT="%3U %3S"
cd "$(dirname "$0")/.."

# Yosys's abc can hang under a long TMPDIR.
export TMPDIR=/tmp
OUT=${BUILD_DIR:-build}/formal

command -v sby > /dev/null || { echo "error: sby not found" >&2; exit 1; }
compgen -G 'formal/*.sby' > /dev/null || { echo "error: no proofs in formal/" >&2; exit 1; }
mkdir -p "$OUT"

# ---- One proof ----
# Writes the proof's row to OUT/NAME.row and its CPU seconds (user and
# system) to OUT/NAME.cpu. Only a PASS passes. A failure, an
# undecided induction or a time-out fails. A proof in bmc mode is bounded,
# and its row gives the depth.
prove() {
  local name=$1 proof=formal/$1.sby status mode depth bound
  test -f "$proof" || { echo "error: $proof is missing" >&2; exit 1; }
  rm -f "$OUT/$name.row" "$OUT/$name.cpu"
  { time timeout "${PROOF_TIMEOUT:-300}" sby -f -d "$OUT/$name" "$proof" > "$OUT/$name.log" 2>&1 || true; } \
    2> "$OUT/$name.cpu"
  status=$(cut -d' ' -f1 "$OUT/$name/status" 2> /dev/null || echo none)
  mode=$(awk '$1 == "mode" { print $2 }' "$proof")
  depth=$(awk '$1 == "depth" { print $2 }' "$proof")
  [ "$mode" = prove ] && bound=unbounded || bound="depth ${depth:-20}"
  printf '%-26s %-10s %s\n' "$name" "$bound" "$status" | tee "$OUT/$name.row"
}

# ---- Report ----
# Every proof of formal/ must have a row from this build, and every row
# must read PASS.
report() {
  local proof name failed=0
  for proof in formal/*.sby; do
    name=$(basename "$proof" .sby)
    if [ ! -f "$OUT/$name.row" ]; then
      printf '%-26s %-10s %s\n' "$name" - "not run"
      failed=$((failed + 1))
    else
      cat "$OUT/$name.row"
      [ "$(awk '{ print $NF }' "$OUT/$name.row")" = PASS ] || failed=$((failed + 1))
    fi
  done
  echo "formal: $failed failed, logs in $OUT"
  test "$failed" -eq 0
}

# With --report the rows are read back. Otherwise the named proofs run, or
# every proof one after another when none is named, and the report follows.
if [ "${1:-}" = --report ]; then
  report
elif [ $# -gt 0 ]; then
  for name in "$@"; do
    prove "$name"
  done
else
  rm -f "$OUT"/*.row
  for proof in formal/*.sby; do
    prove "$(basename "$proof" .sby)"
  done
  report
fi
