#!/usr/bin/env bash
# Prints the eqcheck job that proves in/net.v against in/ref.v, guided by the
# synthesis stages in in/stages. Words: TOP LIBRARY..
set -euo pipefail
top=$1
shift
libs=$(printf "'%s', " "$@")
cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${PNR_EQ_WALL_S:-3600}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
