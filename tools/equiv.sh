#!/bin/sh
# eqcheck of a routed netlist against the reference written at synthesis
# Usage: EQUIV_DIR=DIR SYNTH_DIR=DIR NETLIST=FILE sh tools/equiv.sh TOP
set -eu
top=$1

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
lib_list=""
for lib in asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeregfile_64x64.lib; do
  lib_list="$lib_list${lib_list:+, }'$lib_dir/$lib'"
done

# Inputs sit one folder below the folder that eqcheck runs in
rm -rf "$EQUIV_DIR"
mkdir -p "$EQUIV_DIR/in"
cp "$SYNTH_DIR/reference.v" "$SYNTH_DIR/reference.v.boxes" "$EQUIV_DIR/in/"
cp "$NETLIST" "$EQUIV_DIR/in/netlist.v"
cp -r "$SYNTH_DIR/stages" "$EQUIV_DIR/in/stages"

# The reference holds x where an index can pass the end of an array. The reset
# is held through the two synchronizer stages and two more clocks. The pulse
# rule is off because it wants a partner for the synchronizer flop that drives
# every clear, which free registers do not give; glitches on the clock and the
# reset are then not looked for.
cat > "$EQUIV_DIR/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
reset: {rst_ni: 0}
reset_cycles: 4
golden_x: dont_care
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
control_rule: off
threads: ${THREADS:-2}
budget_wall_s: 5400
report_json: 'report.json'
JOB

cd "$EQUIV_DIR"
eqcheck --config job.yaml
