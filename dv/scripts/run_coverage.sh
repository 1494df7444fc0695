#!/usr/bin/env bash
# runs every suite with coverage, merges the counts and checks the rtl/ total against 90 %
set -u
out_root=$(realpath -m "$1")
shift
rm -rf "$out_root"
COVERAGE=1 dv/scripts/run_tests.sh "$out_root" "$@"
tests_ok=$?
shopt -s nullglob
dats=("$out_root"/*.dat)
if [ ${#dats[@]} -eq 0 ]; then
  echo "FAIL coverage: no coverage data written"
  exit 1
fi
verilator_coverage --write "$out_root/merged.dat" "${dats[@]}" >/dev/null
verilator_coverage --annotate "$out_root/annotate" --annotate-min 1 "$out_root/merged.dat" \
  >"$out_root/annotate.log" 2>&1
summary=$(python3 dv/scripts/coverage_summary.py "$out_root/merged.dat" dv/coverage_exclusions.txt)
echo "$summary"
if echo "$summary" | grep -q "^coverage below"; then
  exit 1
fi
exit $tests_ok
