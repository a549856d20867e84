#!/usr/bin/env bash
# Lay out one unit with the ORFS flow: run.sh <run> <top> <channels or ->
set -euo pipefail
run=$1
top=$2
channels=${3:--}
[[ $channels == - ]] && channels=

root=$(cd "$(dirname "$0")/../.." && pwd)
work=${PNR_DIR:-$root/build/pnr}/$run
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" WORK_HOME="$work"
      UNIT="$top" NUM_CHANNELS="$channels" DESIGN_NICKNAME="$run"
      ${PNR_CORES:+NUM_CORES="$PNR_CORES"})
export TMPDIR=/tmp
rm -rf "$work"
mkdir -p "$work"

# The RTL revision this run reads
{
  echo "top $top"
  echo "channels ${channels:-default}"
  echo "revision $(git -C "$root" log -1 --format=%h -- rtl)"
  echo "flow_revision $(git -C "$root" rev-parse --short HEAD)"
  echo "rtl_clean $(git -C "$root" diff --quiet HEAD -- rtl && echo yes || echo no)"
  echo "skip_incremental_repair ${SKIP_INCREMENTAL_REPAIR:-1}"
  echo "hold_slack_margin ${HOLD_SLACK_MARGIN:-0.2}"
  echo "macro_hold_margin ${LBF_MACRO_HOLD_MARGIN:-0.5}"
  echo "cores ${PNR_CORES:-$(nproc)}"
  echo "started $(date -u +%s)"
} > "$work/run.txt"

status=0
echo "pnr $run: synthesis"
"${flow[@]}" synth > "$work/flow.log" 2>&1 || status=$?
if [[ $status == 0 && -z ${PNR_SYNTH_ONLY:-} ]]; then
  stat=$(ls "$work"/reports/ihp-sg13g2/"$run"/*/synth_stat.txt)
  netlist=$(ls "$work"/results/ihp-sg13g2/"$run"/*/1_2_yosys.v)
  python3 "$root/syn/pnr/floorplan.py" "$stat" "$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lef" \
    "$netlist" "$top" "$work/macro_slots.txt" > "$work/floorplan.txt"
  mapfile -t areas < "$work/floorplan.txt"
  echo "pnr $run: layout (${areas[*]})"
  "${flow[@]}" "${areas[@]}" >> "$work/flow.log" 2>&1 || status=$?
fi
echo "finished $(date -u +%s)" >> "$work/run.txt"
echo "status $status" >> "$work/run.txt"
echo "pnr $run: flow exit $status"
exit "$status"
