#!/usr/bin/env bash
# runs every suite with coverage, merges the counts and checks the rtl/ lines and branches against 90 %
set -u
out_root=$(realpath -m "$1")
shift
rm -rf "$out_root"
COVERAGE=1 dv/scripts/run_tests.sh "$out_root" "$@"
tests_ok=$?

# a suite that wrote no counts leaves its lines unmeasured, so the run fails
shopt -s nullglob
dats=()
missing=0
for suite in "$@"; do
  if [ -s "$out_root/$suite.dat" ]; then
    dats+=("$out_root/$suite.dat")
  else
    echo "FAIL coverage/$suite: no coverage data written"
    missing=1
  fi
  # forked branches of a suite write their own files
  dats+=("$out_root/$suite".*.dat)
done
if [ ${#dats[@]} -eq 0 ]; then
  exit 1
fi

if ! verilator_coverage --write "$out_root/merged.dat" "${dats[@]}" >"$out_root/merge.log" 2>&1; then
  echo "FAIL coverage: merge failed (see $out_root/merge.log)"
  exit 1
fi
verilator_coverage --annotate "$out_root/annotate" --annotate-min 1 "$out_root/merged.dat" \
  >"$out_root/annotate.log" 2>&1
python3 dv/scripts/coverage_summary.py "$out_root/merged.dat" dv/coverage_exclusions.txt
summary_ok=$?
[ "$tests_ok" -eq 0 ] && [ "$summary_ok" -eq 0 ] && [ "$missing" -eq 0 ]
