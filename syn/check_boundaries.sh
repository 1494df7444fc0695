#!/usr/bin/env bash
# lists the combinational paths from an input to an output of every unit of drn_top on the
# elaborated RTL of one build, and fails where they differ from syn/boundary_paths.txt
set -uo pipefail
out_root=$(realpath -m "$1")
top=${2:-drn_top_large}
root=$(pwd)
export TMPDIR=/tmp
mkdir -p "$out_root"
netlist="$out_root/$top.boundary.json"
report="$out_root/$top.boundary.rpt"

if ! yosys -q -l "$out_root/$top.boundary.log" -p "
    read_slang -f rtl/drn.f -D SYNTHESIS --keep-hierarchy --ignore-assertions --top $top
    hierarchy -check -top $top
    proc
    opt_clean
    memory -nomap
    opt_clean
    write_json $netlist" >/dev/null 2>&1; then
  echo "FAIL boundary $top: elaboration (see $out_root/$top.boundary.log)"
  exit 1
fi
if ! python3 "$root/syn/boundary_paths.py" "$netlist" "$top" "$root/syn/boundary_paths.txt" >"$report"; then
  cat "$report"
  echo "FAIL boundary $top: analysis"
  exit 1
fi
rm -f "$netlist"
cat "$report"
echo "PASS boundary $top"
