#!/usr/bin/env bash
# equiv.sh TOP LIST NETLIST STAGES_DIR WORK_DIR [NAME=VALUE ...]
# Proves NETLIST equal to the RTL of TOP with eqcheck. SYNTH_LIBS names the libraries.
set -euo pipefail

top=$1
list=$2
netlist=$3
stages=$4
work=$5
shift 5

# INPUTS
# eqcheck refuses a path through a symbolic link and inputs in its working folder, so the
# inputs are real copies one folder below it.
mkdir -p "$work/in"
work=$(realpath "$work")
root=$(pwd)
rm -rf "$work/in/stages"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# REFERENCE
params=()
for param in "$@"; do
  params+=(-G "$param")
done
gatesyn ref --top "$top" "${params[@]}" --empty-blackboxes --threads "${EQUIV_THREADS:-2}" \
  "$root/syn/asap7_macro_ports.v" -F "$root/$list" \
  -o "$work/in/ref.v" --findings "$work/in/ref.findings"

# JOB
# The macro libraries define the boxes for the reference, the netlist and every stage of the
# hints. With the boxes in a Verilog file beside the reference alone, the checker reads no stage.
libs=""
for lib in $SYNTH_LIBS; do
  libs="$libs${libs:+, }'$lib'"
done

# Fill, tap and decap cells of a routed netlist have no function and no library model, so their
# empty modules are read beside the netlist.
candidate="'in/net.v'"
for stub in ${EQUIV_CELL_STUBS:-}; do
  cp "$stub" "$work/in/"
  candidate="$candidate, 'in/$(basename "$stub")'"
done

cat > "$work/job.yaml" <<JOB
input_paths:
  - 'in/ref.v'
  - [$candidate]
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: ${EQUIV_WALL_S:-7200}
budget_rss_gb: ${EQUIV_RSS_GB:-6}
threads: ${EQUIV_THREADS:-2}
JOB

# PROOF
# Only exit 0 is a proof; 2 is no answer and fails like a difference.
cd "$work"
eqcheck --config job.yaml
