#!/usr/bin/env bash
# tools/equiv.sh WORK_DIR TOP LIB...
# proves WORK_DIR/in/net.v against the reference WORK_DIR/in/ref.v, guided by
# the synthesis stages in WORK_DIR/in/stages; exit 0 only on a proof
set -euo pipefail

work=$1
top=$2
shift 2

# the checker refuses paths through links and inputs in its own folder
cd -P "$work"
mkdir -p in/lib
libs=()
for lib in "$@"; do
  name=$(basename "$lib" .gz)
  if [[ $lib == *.gz ]]; then
    gzip -dc "$lib" > "in/lib/$name"
  else
    cp "$lib" "in/lib/$name"
  fi
  libs+=("'in/lib/$name'")
done

cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${libs[*]}")]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
report_json: report.json
log_file: equiv.log
budget_wall_s: 3600
threads: ${EQUIV_THREADS:-3}
JOB

eqcheck --config job.yaml
