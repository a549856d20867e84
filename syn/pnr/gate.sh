#!/usr/bin/env bash
# Gate-level checks in Icarus: the 16-channel control block and the smallest block from X.
set -euo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
out=build/gate
control_cycles=${GATE_CONTROL_CYCLES:-1000}
max_cycles=${GATE_MAX_CYCLES:-12000}
ref=$PDK_ROOT/ihp-sg13g2/libs.ref
cell_lib=$ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_srams=$(for lib in "$ref"/sg13g2_sram/lib/*_slow_1p08V_125C.lib; do printf 'read_liberty -lib %s; ' "$lib"; done)
sram_models=$(grep '^\${PDK_ROOT}' dv/tb/sg13g2_sram.f | sed "s|\${PDK_ROOT}|$PDK_ROOT|")
models="$ref/sg13g2_stdcell/verilog/sg13g2_udp.v $ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v $sram_models"
rtl=$(git log -1 --format=%h -- rtl)
[[ -z $(git status --porcelain -- rtl) ]] || rtl=$rtl-dirty
mkdir -p "$out"

# Every step prints its wall time and the peak resident size of its process.
measure() {
  /usr/bin/time -f "gate: $1 took %e s, peak %M kB" "${@:2}"
}

# netlist NAME TOP CHANNELS: out/NAME/named.v, with the top level renamed TOP_netlist
# The Yosys step of make synth, unless out/NAME holds a netlist of the same RTL revision.
netlist() {
  local dir=$out/$1
  mkdir -p "$dir"
  if [[ ! -f $dir/netlist.v || $(cat "$dir/revision.txt" 2>/dev/null) != "$rtl" || $rtl == *-dirty ]]; then
    echo "gate: synthesizing $2 at $3 channels, RTL $rtl"
    rm -f "$dir/netlist.v"
    LBF_TOP=$2 LBF_CHANNELS=$3 LBF_OUT=$dir LBF_PERIOD_PS=15625 \
      measure "$1 synthesis" yosys -q -l "$dir/yosys.log" -c syn/synth.tcl || return 1
    rm -f "$dir/dedup.il"
    echo "$rtl" > "$dir/revision.txt"
  fi
  echo "gate: $1 netlist of RTL $(cat "$dir/revision.txt"), $(awk '$NF == "cells" {n = $1} END {print n}' "$dir/stat.txt") cells"
  measure "$1 netlist for Icarus" yosys -q -l "$dir/rename.log" -p "read_liberty -lib $cell_lib;
    $read_srams read_verilog $dir/netlist.v; rename $2 $2_netlist; hierarchy -check -top $2_netlist;
    write_verilog -noattr $dir/named.v"
}

# build NAME TESTBENCH NETLIST: one Icarus model, out/NAME.vvp
# Icarus exits with success when the disk fills up, so the file table that it writes last is
# counted as well. A port width mismatch is only a warning in Icarus, so it fails here.
build() {
  local top
  top=$(basename "$2" .sv)
  rm -f "$out/$1.vvp"
  # shellcheck disable=SC2086
  if measure "$1 model build" iverilog -g2012 -gno-specify -DFUNCTIONAL -s "$top" -o "$out/$1.vvp" \
    $models "$3" "$2" > "$out/$1_build.log" 2>&1; then
    local files
    files=$(grep -m1 '^:file_names' "$out/$1.vvp" | tr -dc '0-9')
    if grep 'Port .* expects' "$out/$1_build.log"; then
      echo "gate: port width mismatch in the $1 model"
      return 1
    fi
    if [[ -n $files && $(sed -n '/^:file_names/,$p' "$out/$1.vvp" | grep -c '";$') == "$files" ]]; then
      grep '^gate: ' "$out/$1_build.log"
      return 0
    fi
    echo "gate: the Icarus model $out/$1.vvp is incomplete (disk full?)"
    return 1
  fi
  tail -20 "$out/$1_build.log"
  echo "gate: the Icarus build of $1 failed"
  return 1
}

status=0

# CONTROL BLOCK FROM X
# Once with the power-on self-test strap set and once without.
echo "gate: control block reset from X, $control_cycles cycles"
if netlist control16 lbf_control 16 && build control syn/pnr/gate_control_reset_tb.sv "$out/control16/named.v"; then
  for strap in post_on post_off; do
    measure "control reset, $strap" vvp -n "$out/control.vvp" +cycles="$control_cycles" +"$strap" \
      > "$out/control_$strap.log" 2>&1 || true
    grep -v '^cycle' "$out/control_$strap.log"
    grep -q "TEST PASSED" "$out/control_$strap.log" || status=1
  done
  rm -f "$out/control.vvp"
else
  status=1
fi

# WHOLE BLOCK FROM X AND SELF-TEST
# The power-on test's own script and model check, with a testbench that Icarus can read and
# that also requires every control output of the block to be known after reset.
# The smallest size that the RTL builds
channels=8
test=top_selftest_post_$channels
echo "gate: $test, at most $max_cycles cycles"
work=$out/$test
rm -rf "$work"
mkdir -p "$work"
if netlist top$channels lbf_top $channels &&
  python3 dv/top/selftest.py prep $test &&
  cp build/tests/$test/{script.txt,expect.json,adc.txt,report.txt} "$work" &&
  build selftest dv/tb/lbf_netlist_tb.sv "$out/top$channels/named.v"; then
  (cd "$work" && measure "self-test run" vvp -n ../selftest.vvp +script=script.txt +post_en=1 \
    +max_cycles="$max_cycles") > "$work/log.txt" 2>&1 || true
  tail -8 "$work/log.txt"
  rm -f "$out/selftest.vvp"
  if ! grep -q "TEST PASSED" "$work/log.txt" || ! python3 dv/top/selftest.py check "$work"; then
    status=1
  fi
else
  status=1
fi

echo "gate: exit $status"
exit $status
