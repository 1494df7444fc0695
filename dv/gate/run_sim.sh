#!/usr/bin/env bash
# builds the top-level gate test in Verilator on the synthesized drn_top_gate
# netlist, or on its RTL when the netlist argument is "rtl", and runs it
set -uo pipefail
out=$(realpath -m "$1")
netlist=$2
root=$(pwd)
jobs=${JOBS:-2}
mkdir -p "$out"

fail() {
  echo "FAIL gate sim: $1"
  echo "0 passed, 1 failed"
  exit 1
}

if [ "$netlist" = rtl ]; then
  mdir="$out/rtl"
  sources="$(grep -v '^\s*$' rtl/drn.f | grep -v 'rtl/top/drn_top_' | tr '\n' ' ') rtl/top/drn_top_gate.sv"
  flags="--assert"
else
  [ -f "$netlist" ] || fail "no netlist at $netlist (make synth-gate writes it)"
  : "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
  cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
  mdir="$out/netlist"
  sources="dv/gate/drn_gate_macros.v $netlist $(ls "$cells"/*RVT*.v | tr '\n' ' ') $cells/empty.v"
  # the cell models' specify blocks carry no delays and are dropped
  flags="-Wno-SPECIFYIGN"
fi

# the testbench and the model are C++, so the model is built with --cc --exe
# and the same timing and unknown-value options as --binary would take
if ! verilator --cc --exe --build -j "$jobs" --timing --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style $flags --top-module drn_top_gate --Mdir "$mdir" -o Vdrn_top_gate \
    -CFLAGS "-O1 -std=c++17 -I$root/dv/model -I$root/dv/tb -I$root/include" \
    $sources "$root/dv/gate/test_gate_top.cpp" $(ls "$root"/dv/model/*.cpp | tr '\n' ' ') \
    >"$mdir.build.log" 2>&1; then
  tail -20 "$mdir.build.log"
  fail "build (see $mdir.build.log)"
fi

"$mdir/Vdrn_top_gate" +verilator+rand+reset+2 +verilator+seed+1 2>&1 | tee "$mdir.log"
status=${PIPESTATUS[0]}
if [ "$status" -ne 0 ]; then
  echo "FAIL gate sim: exit status $status"
  exit 1
fi
grep -q '^[0-9]* passed, 0 failed$' "$mdir.log"
