#!/usr/bin/env bash
# lays out each block named in syn/blocks.txt (or on the command line) with the stock flow
set -euo pipefail
out_root=$(realpath -m "$1")
shift
root=$(pwd)
cores=${NUM_CORES:-$(nproc)}
blocks=("$@")
if [ ${#blocks[@]} -eq 0 ]; then
  mapfile -t blocks < <(grep -v '^#' syn/blocks.txt | awk 'NF {print $1}')
fi
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
status=0
for block in "${blocks[@]}"; do
  work="$out_root/$block"
  mkdir -p "$work"
  files=$(grep -v '^\s*$' rtl/drn.f | grep -v 'rtl/top/drn_top_' | sed "s|^|$root/|" | tr '\n' ' ')
  files="$files $(ls "$root"/rtl/common/asap7/*.sv | tr '\n' ' ')"
  wrapper="$root/syn/blocks/$block.sv"
  [ -f "$wrapper" ] && files="$files $wrapper"
  macros=$(awk -v b="$block" '$1 == b {for (i = 2; i <= NF; i++) print $i}' syn/blocks.txt)
  # a block not yet listed gets every macro kind of the RAM wrappers
  if ! grep -q "^$block\b" syn/blocks.txt; then
    macros=$(sed -n 's/.*\b\(fake[a-z]*[0-9]*_[0-9x]*\) u_ram.*/\1/p' rtl/common/asap7/*.sv | sort -u)
  fi
  lefs=""
  libs=""
  for macro in $macros; do
    lefs="$lefs $FLOW_HOME/platforms/asap7/lef/$macro.lef"
    libs="$libs $FLOW_HOME/platforms/asap7/lib/NLDM/$macro.lib"
  done
  echo "pnr: $block"
  if ! make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
      WORK_HOME="$work" DRN_ROOT="$root" DRN_DESIGN="$block" DRN_VERILOG_FILES="$files" \
      DRN_MACRO_LEFS="$lefs" DRN_MACRO_LIBS="$libs" NUM_CORES="$cores" \
      >"$work/flow.log" 2>&1; then
    echo "FAIL pnr $block (see $work/flow.log)"
    status=1
    continue
  fi
  syn/check_pnr.sh "$work" "$block" || status=1
done
exit $status
