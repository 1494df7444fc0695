#!/usr/bin/env bash
# starts the synthesized drn_top_gate netlist from unknown values in Icarus and
# checks that every control output is known from the end of reset on
set -euo pipefail
out=$(realpath -m "$1")
netlist=$2
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
if [ ! -f "$netlist" ]; then
  echo "FAIL gate reset: no netlist at $netlist (make synth-gate writes it)"
  echo "0 passed, 1 failed"
  exit 1
fi
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
mkdir -p "$out"

# the cell models' edge-sensitive specify paths are not supported and only warn
if ! iverilog -g2012 -o "$out/reset.vvp" -s drn_gate_reset_tb dv/gate/drn_gate_reset_tb.sv \
    dv/gate/drn_gate_macros.v "$netlist" "$cells"/*RVT*.v "$cells"/empty.v >"$out/compile.log" 2>&1; then
  grep -v "sorry: ifnone" "$out/compile.log" | head -20
  echo "FAIL gate reset: compile (see $out/compile.log)"
  echo "0 passed, 1 failed"
  exit 1
fi
vvp -n "$out/reset.vvp" | tee "$out/reset.log"
grep -q '^[0-9]* passed, 0 failed$' "$out/reset.log"
