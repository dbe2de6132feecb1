#!/usr/bin/env bash
# ============================================================================
# eqcheck_job.sh : job file of a netlist-to-RTL equivalence check
# ============================================================================
set -euo pipefail

top=$1
clock=$2
shift 2

libraries=""
for library in "$@"; do
  libraries+="${libraries:+, }'${library}'"
done

# Tap, filler and decap cells of the layout carry no logic.
cat <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '${top}'
verilog_design2_top: '${top}'
liberty_files: [${libraries}]
mode: replace
golden_x: free
coarse_cells: true
clock: ['${clock}']
hints: ['in/stages']
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
budget_wall_s: 3600
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
