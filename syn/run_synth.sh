#!/usr/bin/env bash
# synthesizes a build bottom up with the reference flow's yosys, one job per
# distinct module, then times the assembled netlist whole at the slow corner
set -euo pipefail
out_root=$(realpath -m "$1")
top=${2:-drn_top_large}
root=$(pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
cores=${NUM_CORES:-$(nproc)}
export TMPDIR=/tmp
work="$out_root/$top"
mkdir -p "$work"
files=$(grep -v '^\s*$' rtl/drn.f | sed "s|^|$root/|" | tr '\n' ' ')
files="$files $(ls "$root"/rtl/common/asap7/*.sv | tr '\n' ' ')"
# a top kept out of the file list, such as the gate-level build, is added by name
if ! grep -qx "rtl/top/$top.sv" rtl/drn.f && [ -f "rtl/top/$top.sv" ]; then
  files="$files $root/rtl/top/$top.sv"
fi
macros=$(sed -n 's/.*\b\(fake[a-z]*[0-9]*_[0-9x]*\) u_ram.*/\1/p' rtl/common/asap7/*.sv | sort -u)
lefs=""
libs=""
for macro in $macros; do
  lefs="$lefs $FLOW_HOME/platforms/asap7/lef/$macro.lef"
  libs="$libs $FLOW_HOME/platforms/asap7/lib/NLDM/$macro.lib"
done
flow() {
  local design=$1 home=$2
  shift 2
  make -C "$home" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$home" DRN_ROOT="$root" DRN_DESIGN="$design" DRN_VERILOG_FILES="$files" \
    DRN_MACRO_LEFS="$lefs" DRN_MACRO_LIBS="$libs" NUM_CORES="$cores" "$@"
}
results() {
  echo "$1/results/asap7/$2/base"
}

# elaborate the whole build once
echo "synth: $top"
if ! flow "$top" "$work" "$(results "$work" "$top")/1_1_yosys_canonicalize.rtlil" >"$work/elab.log" 2>&1; then
  echo "FAIL synth $top: elaboration (see $work/elab.log)"
  exit 1
fi

# one module file per distinct module
split="$work/split"
rm -rf "$split"
mkdir -p "$split"
if ! DRN_TOP="$top" DRN_SPLIT_DIR="$split" DRN_CANONICAL="$(results "$work" "$top")/1_1_yosys_canonicalize.rtlil" \
    yosys -q -l "$work/split.log" -c "$root/syn/split.tcl" >/dev/null 2>&1; then
  echo "FAIL synth $top: module split (see $work/split.log)"
  exit 1
fi
grep '^split:' "$work/split.log"

# largest modules first
synth_module() {
  local module=$1 home="$work/modules/$1"
  mkdir -p "$(results "$home" "$module")"
  cp "$split/$module.rtlil" "$(results "$home" "$module")/1_1_yosys_canonicalize.rtlil"
  # one module per job, so the size rule for keeping hierarchy has nothing to decide
  if flow "$module" "$home" SYNTH_MINIMUM_KEEP_SIZE= do-yosys >"$home/synth.log" 2>&1; then
    echo "synth: $module done"
  else
    echo "FAIL synth $top: module $module (see $home/synth.log)"
    return 1
  fi
}
export -f synth_module flow results
export work split root files lefs libs cores top
status=0
(cd "$split" && ls -S *.rtlil | sed 's/\.rtlil$//') |
  xargs -P "$cores" -I{} bash -c 'synth_module {}' || status=1
if [ "$status" -ne 0 ]; then
  echo "FAIL synth $top: module synthesis"
  exit 1
fi

netlist="$work/$top.v"
rm -f "$netlist"
while read -r module; do
  cat "$(results "$work/modules/$module" "$module")/1_2_yosys.v" >>"$netlist"
done <"$split/jobs.txt"

flow_value() {
  flow "$top" "$work" --no-print-directory "print-$1" | sed -n "s/^$1: //p"
}
DRN_NETLIST="$netlist" DRN_TOP="$top" DRN_SDC="$root/syn/constraints.sdc" DRN_ROOT="$root" \
  DRN_LIBS="$(flow_value LIB_FILES)" DRN_LEFS="$(flow_value TECH_LEF) $(flow_value SC_LEF) $lefs" \
  openroad -no_init -threads "$cores" -exit "$root/syn/synth_report.tcl" 2>&1 | grep -v '^Warning' >"$work/timing.rpt" || true
# combinational paths through each unit, from OpenSTA alone, which keeps the unit pins
DRN_NETLIST="$netlist" DRN_TOP="$top" DRN_SDC="$root/syn/constraints.sdc" DRN_ROOT="$root" \
  DRN_LIBS="$(flow_value LIB_FILES)" sta -no_init -threads "$cores" -exit "$root/syn/boundary_report.tcl" 2>&1 |
  grep -v '^Warning' | sed -n '/^unit boundary paths/,$p' >>"$work/timing.rpt" || true
cat "$work/timing.rpt"
for section in "^cells by unit" "^worst slack by unit" "^worst setup paths" "^tns max " "^wns max " \
  "^unit boundary paths$" "^unit boundary paths found: "; do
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
