#!/usr/bin/env bash
# eqcheck of one netlist against the RTL reference, with a one-line figure
# Usage: eqcheck.sh LABEL RUN_DIR REFERENCE NETLIST STAGES_DIR BUDGET_S [IGNORED_CELL...]
set -u

label=$1
run=$2
reference=$3
netlist=$4
stages=$5
budget=$6
shift 6
ignored=("$@")
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM

fail() {
  echo "eqcheck $label: FAIL ($1)"
  exit 1
}

for input in "$reference" "$reference.boxes" "$netlist"; do
  [ -f "$input" ] || fail "missing $input"
done
[ -d "$stages" ] || fail "missing stages folder $stages"

# eqcheck refuses inputs in its working folder and paths through links, so
# the run folder is resolved and the inputs are copied one folder below it.
rm -rf "$run"
mkdir -p "$run/in"
run=$(readlink -f "$run")
cp "$reference" "$run/in/ref.v"
cp "$reference.boxes" "$run/in/ref.v.boxes"
cp "$netlist" "$run/in/net.v"
cp -r "$stages" "$run/in/stages"

# Clears and presets, which the control rule would have covered. The two
# block tops hold the reset synchronizer, a unit synthesized alone does not.
unit=()
case ${EQCHECK_TOP:-swl_lpm} in
  swl_lpm | swl_flow) ;;
  *) unit=(--unit) ;;
esac
python3 "$(dirname "$0")/reset_nets.py" "${unit[@]}" "$run/in/net.v" || fail "clear or preset behind logic"

libs=()
for lib in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz fakeram_256x64.lib fakeregfile_128x64.lib; do
  [ -f "$libdir/$lib" ] || fail "missing library $lib"
  libs+=("'$(readlink -f "$libdir/$lib")'")
done
lib_list=$(IFS=,; echo "${libs[*]}")

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '${EQCHECK_TOP:-swl_lpm}'"
  echo "verilog_design2_top: '${EQCHECK_TOP:-swl_lpm}'"
  echo "liberty_files: [$lib_list]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['in/stages']"
  # eqcheck finds no partner for the last stage of the reset synchronizer and
  # stops at its control rule (exit 2), also on a two-flop test design. The
  # rule is off, so glitches on the clears go unseen by eqcheck, and
  # reset_nets.py checks those nets in the netlist instead.
  echo "control_rule: off"
  if [ ${#ignored[@]} -gt 0 ]; then
    echo "ignored_cells: [$(IFS=,; echo "${ignored[*]}")]"
  fi
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "threads: ${EQCHECK_THREADS:-2}"
  echo "budget_wall_s: $budget"
} > "$run/job.yaml"

# Cells of the netlist, physical-only cells left out
cells=$(grep -E '^\s+[A-Za-z_][A-Za-z0-9_]*\s+\\?[^ ]+\s*\(' "$run/in/net.v" |
  grep -vE '^\s+(module|input|output|inout|wire|assign|reg)\b' |
  grep -vcE '^\s+(TAPCELL|FILLER|DECAP)')

start=$SECONDS
(cd "$run" && eqcheck --config job.yaml > run.log 2>&1)
status=$?
elapsed=$((SECONDS - start))

case $status in
  0) verdict="equivalent" ;;
  1) verdict="NOT equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="netlist refused" ;;
  4) verdict="job, library or reference refused" ;;
  *) verdict="could not run" ;;
esac
grep -m 1 -o "Verdict: .*" "$run/eqcheck.log" "$run/run.log" 2>/dev/null | head -n 1 | sed 's/^[^:]*:Verdict/Verdict/'
if [ $status -eq 0 ]; then
  echo "eqcheck $label: PASS, $verdict, ${elapsed} s, $cells cells"
else
  tail -n 20 "$run/run.log"
  echo "eqcheck $label: FAIL, $verdict (exit $status), ${elapsed} s, $cells cells, log $run/eqcheck.log"
  exit 1
fi
