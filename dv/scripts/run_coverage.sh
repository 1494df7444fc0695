#!/usr/bin/env bash
# runs every suite with coverage, merges the counts and checks lines, branches and cover points of rtl/
set -u
out_root=$(realpath -m "$1")
shift
known=dv/tests/known_failures.txt
rm -rf "$out_root"
mkdir -p "$out_root"

# the suites' own verdicts are the test verdicts of this run, whose counters slow every suite,
# so each suite's wall-clock limit is doubled
COVERAGE=1 DRN_TIMEOUT_SCALE=${DRN_TIMEOUT_SCALE:-2} dv/scripts/run_tests.sh "$out_root" "$@" | tee "$out_root/tests.log" |
  sed -E 's/^([0-9]+ passed, [0-9]+ failed)$/tests: \1/'
closing=$(tail -1 "$out_root/tests.log")
if [[ $closing =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
  passed=${BASH_REMATCH[1]}
  failed=${BASH_REMATCH[2]}
else
  echo "FAIL coverage/tests: no closing count from the test run"
  passed=0
  failed=1
fi

# a job (a suite or one group of it) that wrote no counts leaves its lines unmeasured; forked
# branches and benches of a job write their own files beside its own
shopt -s nullglob
checks=()
[ -s "$out_root/jobs.txt" ] || checks+=("FAIL coverage/jobs: the test run wrote no job list")
while read -r job; do
  name=${job/:/.}
  [ -s "$out_root/$name.dat" ] || checks+=("FAIL coverage/$name: no coverage data written")
done < <(cat "$out_root/jobs.txt" 2>/dev/null)
dats=("$out_root"/*.dat)

summary_ok=0
if [ ${#dats[@]} -eq 0 ]; then
  checks+=("FAIL coverage/merge: no coverage data")
elif ! verilator_coverage --write "$out_root/merged.dat" "${dats[@]}" >"$out_root/merge.log" 2>&1; then
  checks+=("FAIL coverage/merge: see $out_root/merge.log")
else
  verilator_coverage --annotate "$out_root/annotate" --annotate-min 1 "$out_root/merged.dat" \
    >"$out_root/annotate.log" 2>&1
  python3 dv/scripts/coverage_summary.py "$out_root/merged.dat" dv/coverage_exclusions.txt \
    dv/coverage/drn_cover_points.sv >"$out_root/summary.log" 2>&1 || summary_ok=$?
  grep -vE "^(PASS|FAIL) " "$out_root/summary.log"
  while read -r line; do
    checks+=("$line")
  done < <(grep -E "^(PASS|FAIL) " "$out_root/summary.log")
  for kind in line branch; do
    grep -q "^[A-Z]* coverage/$kind:" "$out_root/summary.log" ||
      checks+=("FAIL coverage/$kind: no total from the summary")
  done
fi
[ "$summary_ok" -eq 0 ] || checks+=("FAIL coverage/summary: exit status $summary_ok")

# coverage checks count like tests, a listed shortfall as a known failure
known_failed=0
for line in "${checks[@]}"; do
  echo "$line"
  name=${line#* }
  name=${name%%:*}
  if [[ $line == PASS* ]]; then
    passed=$((passed + 1))
  elif grep -qx "$name" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
  fi
done
if [ "$known_failed" -gt 0 ]; then
  echo "known coverage shortfalls (listed in doc/known_issues.rst): $known_failed"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
