#!/usr/bin/env bash
# builds and runs test suites, six at a time, then prints the closing count
set -u
export TIMEFORMAT="%R %U %S"
out_root=$(realpath -m "$1")
shift
known=dv/tests/known_failures.txt
jobs=${DRN_TEST_JOBS:-6}
mkdir -p "$out_root"

run_suite() {
  local suite=$1 out_root=$2
  local out="$out_root/$suite" log="$out_root/$suite.log" verdicts="$out_root/$suite.verdicts"
  mkdir -p "$out"
  : >"$verdicts"
  rm -f "$out_root/$suite.run.time"
  # wall, user and system seconds of the build and of the run, each in its own file
  { time make -s -f dv/scripts/suite.mk SUITE="$suite" OUT="$out" >"$out_root/$suite.build.log" 2>&1; } \
    2>"$out_root/$suite.build.time"
  if [ $? -ne 0 ]; then
    echo "FAIL $suite/build (see $out_root/$suite.build.log)" >>"$verdicts"
    echo "END" >>"$verdicts"
    return
  fi
  local top args limit status
  top=$(sed -n 's/^SUITE_TOP *:\?= *//p' "dv/tests/$suite/suite.mk")
  args=$(sed -n 's/^SUITE_ARGS *:\?= *//p' "dv/tests/$suite/suite.mk")
  limit=$(sed -n 's/^SUITE_TIMEOUT *:\?= *//p' "dv/tests/$suite/suite.mk")
  limit=$((${limit:-1800} * ${DRN_TIMEOUT_SCALE:-1}))
  { time DRN_COVERAGE_FILE="$out_root/$suite.dat" timeout "$limit" "$out/V$top" \
    +verilator+rand+reset+2 +verilator+seed+1 $args ${DRN_TEST_ARGS:-} >"$log" 2>&1; } \
    2>"$out_root/$suite.run.time"
  status=$?
  grep -E "^(PASS|FAIL) " "$log" | sed -E "s#^(PASS|FAIL) #\1 $suite/#" >>"$verdicts"
  if [ "$status" -ne 0 ]; then
    echo "FAIL $suite/exit: status $status (see $log)" >>"$verdicts"
  fi
  if ! grep -qE "^(PASS|FAIL) " "$log"; then
    echo "FAIL $suite/no-result (see $log)" >>"$verdicts"
  fi
  echo "END" >>"$verdicts"
}
export -f run_suite

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_suite "$1" "$2"' _ {} "$out_root"

passed=0
failed=0
known_failed=0
for suite in "$@"; do
  # a suite whose runner was stopped before its end counts as failed
  if ! grep -qx "END" "$out_root/$suite.verdicts" 2>/dev/null; then
    echo "FAIL $suite/incomplete"
    failed=$((failed + 1))
  fi
  while read -r verdict name; do
    [ "$verdict" = END ] && continue
    name=${name%%:*}
    echo "$verdict $name"
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    elif grep -qx "$name" "$known" 2>/dev/null; then
      known_failed=$((known_failed + 1))
    else
      failed=$((failed + 1))
      case $name in
        */build) tail -20 "$out_root/$suite.build.log" ;;
        */exit | */no-result) tail -5 "$out_root/$suite.log" ;;
      esac
    fi
  done <"$out_root/$suite.verdicts"
done

# build and run times of each suite, model builds counted in the suite that made them
for suite in "$@"; do
  read -r build_wall build_user build_system 2>/dev/null <"$out_root/$suite.build.time"
  read -r run_wall run_user run_system 2>/dev/null <"$out_root/$suite.run.time"
  awk -v suite="$suite" -v bw="${build_wall:-0}" -v bu="${build_user:-0}" -v bs="${build_system:-0}" \
    -v rw="${run_wall:-0}" -v ru="${run_user:-0}" -v rs="${run_system:-0}" 'BEGIN {
    printf "suite %s: wall %.0f s, cpu %.0f s (build %.0f s, cpu %.0f s; run %.0f s, cpu %.0f s)\n",
      suite, bw + rw, bu + bs + ru + rs, bw, bu + bs, rw, ru + rs }'
  unset build_wall build_user build_system run_wall run_user run_system
done
if [ "$known_failed" -gt 0 ]; then
  echo "known failures (listed in doc/known_issues.rst): $known_failed"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
