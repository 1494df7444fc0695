#!/usr/bin/env bash
# synthesizes one top with the reference flow's yosys, then times the netlist at the slow corner
set -euo pipefail
out_root=$(realpath -m "$1")
top=${2:-drn_top_large}
root=$(pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
export TMPDIR=/tmp
work="$out_root/$top"
mkdir -p "$work"
files=$(grep -v '^\s*$' rtl/drn.f | sed "s|^|$root/|" | tr '\n' ' ')
files="$files $(ls "$root"/rtl/common/asap7/*.sv | tr '\n' ' ')"
macros=$(sed -n 's/.*\b\(fake[a-z]*[0-9]*_[0-9x]*\) u_ram.*/\1/p' rtl/common/asap7/*.sv | sort -u)
lefs=""
libs=""
for macro in $macros; do
  lefs="$lefs $FLOW_HOME/platforms/asap7/lef/$macro.lef"
  libs="$libs $FLOW_HOME/platforms/asap7/lib/NLDM/$macro.lib"
done
flow=(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work" DRN_ROOT="$root" DRN_DESIGN="$top" DRN_VERILOG_FILES="$files"
  DRN_MACRO_LEFS="$lefs" DRN_MACRO_LIBS="$libs" NUM_CORES="$(nproc)")
echo "synth: $top"
if ! "${flow[@]}" "$work/results/asap7/$top/base/1_2_yosys.v" >"$work/synth.log" 2>&1; then
  echo "FAIL synth $top (see $work/synth.log)"
  exit 1
fi
flow_value() {
  "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"
}
DRN_NETLIST="$work/results/asap7/$top/base/1_2_yosys.v" DRN_TOP="$top" DRN_SDC="$root/syn/constraints.sdc" \
  DRN_LIBS="$(flow_value LIB_FILES)" DRN_LEFS="$(flow_value TECH_LEF) $(flow_value SC_LEF) $lefs" \
  openroad -no_init -exit "$root/syn/synth_report.tcl" 2>&1 | grep -v '^Warning' | tee "$work/timing.rpt"
for section in "^cells by unit" "^worst setup paths" "^tns max " "^wns max "; do
  if ! grep -q "$section" "$work/timing.rpt"; then
    echo "FAIL synth $top: report section '$section' missing"
    exit 1
  fi
done
if grep -q "^wns max -" "$work/timing.rpt"; then
  echo "FAIL synth $top: negative setup slack"
  exit 1
fi
echo "PASS synth $top"
