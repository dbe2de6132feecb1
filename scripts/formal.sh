#!/usr/bin/env bash
# ============================================================================
# formal.sh : run the SymbiYosys proofs of formal/
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

# Yosys's abc can hang under a long TMPDIR.
export TMPDIR=/tmp
OUT=${BUILD_DIR:-build}/formal

command -v sby > /dev/null || { echo "error: sby not found" >&2; exit 1; }
compgen -G 'formal/*.sby' > /dev/null || { echo "error: no proofs in formal/" >&2; exit 1; }
mkdir -p "$OUT"

# ---- Proofs ----
# Only a PASS passes. A failure, an undecided induction or a time-out fails
# the target. A proof in bmc mode is bounded, and its depth is printed.
failed=0
for proof in formal/*.sby; do
  name=$(basename "$proof" .sby)
  timeout "${PROOF_TIMEOUT:-300}" sby -f -d "$OUT/$name" "$proof" > "$OUT/$name.log" 2>&1 || true
  status=$(cut -d' ' -f1 "$OUT/$name/status" 2> /dev/null || echo none)
  mode=$(awk '$1 == "mode" { print $2 }' "$proof")
  depth=$(awk '$1 == "depth" { print $2 }' "$proof")
  [ "$mode" = prove ] && bound=unbounded || bound="depth ${depth:-20}"
  printf '%-26s %-10s %s\n' "$name" "$bound" "$status"
  if [ "$status" != PASS ]; then
    failed=$((failed + 1))
  fi
done
echo "formal: $failed failed, logs in $OUT"
test "$failed" -eq 0
