#!/usr/bin/env bash
# =============================================================================
# equivalence.sh : eqcheck job of a netlist against its RTL reference
# =============================================================================

# Run as: tools/equivalence.sh FOLDER TOP BUDGET_S "LIBS"
# FOLDER/in holds ref.v, ref.v.boxes, net.v and the stages folder. eqcheck
# refuses inputs in its working folder, so they lie one folder below it.

set -euo pipefail

if [[ $# -ne 4 ]]; then
  echo "equivalence.sh: FOLDER TOP BUDGET_S LIBS expected" >&2
  exit 2
fi
folder=$1
top=$2
budget=$3
read -r -a libs <<< "$4"

for file in in/ref.v in/ref.v.boxes in/net.v in/stages; do
  if [[ ! -e $folder/$file ]]; then
    echo "equivalence.sh: $folder/$file is missing" >&2
    exit 2
  fi
done

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------

library_list=""
for library in "${libs[@]}"; do
  library_list+="${library_list:+, }'$library'"
done

cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$library_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------

cd "$folder"
exec eqcheck --config job.yaml
