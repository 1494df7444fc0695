#!/usr/bin/env bash
# builds and runs test suites, then prints the closing count
set -u
out_root=$1
shift
known=dv/tests/known_failures.txt
passed=0
failed=0
known_failed=0
mkdir -p "$out_root"
for suite in "$@"; do
  out="$out_root/$suite"
  log="$out_root/$suite.log"
  mkdir -p "$out"
  if ! make -s -f dv/scripts/suite.mk SUITE="$suite" OUT="$out" >"$out_root/$suite.build.log" 2>&1; then
    echo "FAIL $suite/build (see $out_root/$suite.build.log)"
    tail -20 "$out_root/$suite.build.log"
    failed=$((failed + 1))
    continue
  fi
  top=$(sed -n 's/^SUITE_TOP *:\?= *//p' "dv/tests/$suite/suite.mk")
  args=$(sed -n 's/^SUITE_ARGS *:\?= *//p' "dv/tests/$suite/suite.mk")
  DRN_COVERAGE_FILE="$out_root/$suite.dat" timeout 1200 "$out/V$top" +verilator+rand+reset+2 +verilator+seed+1 $args >"$log" 2>&1
  status=$?
  grep -E "^(PASS|FAIL) " "$log" | sed -E "s#^(PASS|FAIL) #\1 $suite/#"
  while read -r verdict name _; do
    full="$suite/${name%:}"
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    elif grep -qx "$full" "$known" 2>/dev/null; then
      known_failed=$((known_failed + 1))
    else
      failed=$((failed + 1))
    fi
  done < <(grep -E '^(PASS|FAIL) ' "$log")
  if [ "$status" -ne 0 ]; then
    echo "FAIL $suite/exit (status $status, see $log)"
    tail -5 "$log"
    failed=$((failed + 1))
  fi
  if ! grep -qE '^(PASS|FAIL) ' "$log"; then
    echo "FAIL $suite/no-result (see $log)"
    failed=$((failed + 1))
  fi
done
if [ "$known_failed" -gt 0 ]; then
  echo "known failures (listed in doc/known_issues.rst): $known_failed"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
