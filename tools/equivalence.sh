#!/usr/bin/env bash
# =============================================================================
# equivalence.sh : eqcheck job of a netlist against its RTL reference
# =============================================================================

# Run as: tools/equivalence.sh FOLDER TOP BUDGET_S "LIBS" ["KEYS"]
# FOLDER/in holds ref.v, ref.v.boxes, net.v and the stages folder. eqcheck
# refuses inputs in its working folder, so they lie one folder below it.
# KEYS holds further job lines of the unit, separated by semicolons.

set -euo pipefail

if [[ $# -lt 4 || $# -gt 5 ]]; then
  echo "equivalence.sh: FOLDER TOP BUDGET_S LIBS [KEYS] expected" >&2
  exit 2
fi
folder=$1
top=$2
budget=$3
read -r -a libs <<< "$4"
keys=${5:-}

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

# Keys of the unit, each in place of a common line of the same key
IFS=';' read -r -a lines <<< "$keys"
for line in "${lines[@]}"; do
  line="$(sed -E 's/^[[:space:]]+|[[:space:]]+$//g' <<< "$line")"
  if [[ -z $line ]]; then
    continue
  fi
  key=${line%%:*}
  if [[ ! $key =~ ^[a-z_0-9]+$ || $line != *:* ]]; then
    echo "equivalence.sh: job line not understood: $line" >&2
    exit 2
  fi
  sed -i "/^$key:/d" "$folder/job.yaml"
  echo "$line" >> "$folder/job.yaml"
done

# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------

cd "$folder"
exec eqcheck --config job.yaml
