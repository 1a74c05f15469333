#!/usr/bin/env bash
# Unit by unit: each top-level unit of the reduced build synthesized alone and
# proved against its own reference
# Usage: eqcheck_units.sh OUT_DIR BUDGET_S UNIT...
set -u

out=$1
budget=$2
shift 2
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
here=$(cd "$(dirname "$0")" && pwd)

libs=()
for lib in asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz fakeram_256x64.lib fakeregfile_128x64.lib; do
  libs+=(--lib "$libdir/$lib")
done

status=0
for unit in "$@"; do
  dir=$out/$unit
  rm -rf "$dir"
  mkdir -p "$dir"
  parameter=(-G "Cfg=swl_lpm_pkg::CfgReduced")
  [ "$unit" = swl_lpm ] && parameter=(-G Build=2)

  if ! gatesyn --top "$unit" "${libs[@]}" "${parameter[@]}" --sdc "$SWL_ROOT/syn/swl_lpm.sdc" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --same-polarity --threads "${EQCHECK_THREADS:-2}" --stages "$dir/stages" -f "$SWL_ROOT/rtl/swl_lpm.f" \
    -o "$dir/net.v" > "$dir/synth.log" 2>&1; then
    tail -n 5 "$dir/synth.log"
    echo "eqcheck $unit: FAIL (synthesis)"
    status=1
    continue
  fi
  if ! gatesyn ref --top "$unit" "${libs[@]}" "${parameter[@]}" -f "$SWL_ROOT/rtl/swl_lpm.f" \
    -o "$dir/ref.v" --findings "$dir/findings.txt" > "$dir/ref.log" 2>&1; then
    tail -n 5 "$dir/ref.log"
    echo "eqcheck $unit: FAIL (reference)"
    status=1
    continue
  fi
  EQCHECK_TOP=$unit "$here/eqcheck.sh" "$unit" "$dir/run" "$dir/ref.v" "$dir/net.v" "$dir/stages" "$budget" ||
    status=1
done
exit $status
