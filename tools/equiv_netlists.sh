#!/usr/bin/env bash
# equiv_netlists.sh TOP GOLDEN CANDIDATE WORK_DIR
# Proves the netlist CANDIDATE equal to the netlist GOLDEN with eqcheck. SYNTH_LIBS names the libraries.
set -euo pipefail

top=$1
golden=$2
candidate=$3
work=$4

# INPUTS
# As in equiv.sh, the inputs are real copies one folder below the working folder.
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$golden" "$work/in/golden.v"
cp "$candidate" "$work/in/net.v"

# JOB
libs=""
for lib in $SYNTH_LIBS; do
  libs="$libs${libs:+, }'$lib'"
done

candidate_files="'in/net.v'"
for stub in ${EQUIV_CELL_STUBS:-}; do
  cp "$stub" "$work/in/"
  candidate_files="$candidate_files, 'in/$(basename "$stub")'"
done

# Both sides are cell netlists, so the job takes no hints and no word-level reading of the golden.
cat > "$work/job.yaml" <<JOB
input_paths:
  - 'in/golden.v'
  - [$candidate_files]
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
clock: ['clk']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: ${EQUIV_WALL_S:-7200}
budget_rss_gb: ${EQUIV_RSS_GB:-6}
threads: ${EQUIV_THREADS:-2}
JOB

# PROOF
# Only exit 0 is a proof.
cd "$work"
eqcheck --config job.yaml
