#!/usr/bin/env bash
# Usage: dv/fourstate/build.sh OUT_DIR NUM_CHANNELS [iverilog options]
set -euo pipefail
out=$(realpath -m "$1")
channels=$2
shift 2
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
ref=$PDK_ROOT/ihp-sg13g2/libs.ref
read_srams=$(for lib in "$ref"/sg13g2_sram/lib/*_slow_1p08V_125C.lib; do printf 'read_liberty -lib %s; ' "$lib"; done)
sram_models=$(grep '^\${PDK_ROOT}' dv/tb/sg13g2_sram.f | sed "s|\${PDK_ROOT}|$PDK_ROOT|")
mkdir -p "$out"
rm -f "$out/netlist.v" "$out/model.vvp"

# WORD-LEVEL NETLIST
# Every known-value check of the RTL stays in the netlist as an lbf_known_check instance.
script="$read_srams read_slang -D SYNTHESIS -D LBF_KNOWN_CHECKS -D LBF_SG13G2_MACROS"
script+=" dv/fourstate/lbf_known_check_bb.sv -f rtl/lbf.f --top lbf_top -G NUM_CHANNELS=$channels;"
script+=" bwmuxmap; rename lbf_top lbf_top_netlist; write_verilog -noattr $out/netlist.v"
yosys -q -l "$out/yosys.log" -p "$script"
checks=$(grep -c '^ *lbf_known_check ' "$out/netlist.v" || true)
echo "four-state netlist at $channels channels: $checks known-value checkers"
if [[ $checks == 0 ]]; then
  echo "the netlist holds no lbf_known_check instance"
  exit 1
fi

# ICARUS MODEL
# A port width mismatch is only a warning in Icarus, and Icarus reports success on a full
# disk, so the file table that it writes last is counted as well.
# shellcheck disable=SC2086
if ! iverilog -g2012 -gno-specify -DFUNCTIONAL -DLBF_KNOWN_CHECKS "$@" -s lbf_netlist_tb \
  -Plbf_netlist_tb.NUM_CHANNELS="$channels" -o "$out/model.vvp" $sram_models \
  dv/fourstate/lbf_known_check.sv "$out/netlist.v" dv/tb/lbf_netlist_tb.sv > "$out/iverilog.log" 2>&1; then
  tail -20 "$out/iverilog.log"
  echo "the Icarus build failed"
  exit 1
fi
cat "$out/iverilog.log"
if grep -q 'Port .* expects' "$out/iverilog.log"; then
  echo "port width mismatch in the Icarus model"
  exit 1
fi
files=$(grep -m1 '^:file_names' "$out/model.vvp" | tr -dc '0-9')
if [[ -z $files || $(sed -n '/^:file_names/,$p' "$out/model.vvp" | grep -c '";$') != "$files" ]]; then
  echo "the Icarus model $out/model.vvp is incomplete (disk full?)"
  exit 1
fi
