#!/usr/bin/env bash
# builds and runs test suites, DRN_TEST_JOBS at a time, then prints the closing count
set -u
export TIMEFORMAT="%R %U %S"
out_root=$(realpath -m "$1")
shift
known=dv/tests/known_failures.txt
jobs=${DRN_TEST_JOBS:-6}
mkdir -p "$out_root"

suite_value() {
  sed -n "s/^$2 *:\?= *//p" "dv/tests/$1/suite.mk"
}

source "$(dirname "$0")/pool.sh"

# one job is a suite or, for a suite that lists SUITE_GROUPS, one group of it run by the suite's binary
run_job() {
  local job=$1 out_root=$2
  local suite=${job%%:*} group=
  [ "$job" != "$suite" ] && group=${job#*:}
  local name=${job/:/.}
  local out="$out_root/$suite" log="$out_root/$name.log" verdicts="$out_root/$name.verdicts"
  mkdir -p "$out"
  : >"$verdicts"
  rm -f "$out_root/$name.run.time"

  # the groups of a suite share its binary, which the first of them builds
  { time flock "$out_root/$suite.build.lock" make -s -f dv/scripts/suite.mk SUITE="$suite" OUT="$out" \
    >"$out_root/$name.build.log" 2>&1; } 2>"$out_root/$name.build.time"
  if [ $? -ne 0 ]; then
    echo "FAIL $name/build (see $out_root/$name.build.log)" >>"$verdicts"
    echo "END" >>"$verdicts"
    return 0
  fi

  local top args limit status
  top=$(suite_value "$suite" SUITE_TOP)
  args=$(suite_value "$suite" SUITE_ARGS)
  limit=$(suite_value "$suite" SUITE_TIMEOUT)
  limit=$((${limit:-1800} * ${DRN_TIMEOUT_SCALE:-1}))
  { time DRN_COVERAGE_FILE="$out_root/$name.dat" timeout "$limit" "$out/V$top" \
    +verilator+rand+reset+2 +verilator+seed+1 $args ${DRN_TEST_ARGS:-} $group >"$log" 2>&1; } \
    2>"$out_root/$name.run.time"
  status=$?
  grep -E "^(PASS|FAIL) " "$log" | sed -E "s#^(PASS|FAIL) #\1 $suite/#" >>"$verdicts"
  if [ "$status" -ne 0 ]; then
    echo "FAIL $name/exit: status $status (see $log)" >>"$verdicts"
  fi
  if ! grep -qE "^(PASS|FAIL) " "$log"; then
    echo "FAIL $name/no-result (see $log)" >>"$verdicts"
  fi
  echo "END" >>"$verdicts"
  return 0
}
export -f suite_value with_slot run_job

suite_jobs() {
  local groups group
  groups=$(suite_value "$1" SUITE_GROUPS)
  if [ -z "$groups" ]; then
    echo "$1"
    return
  fi
  for group in $groups; do
    echo "$1:$group"
  done
}

# Every group the test program selects by name must run in exactly one listed job, or a group added
# to the program would silently drop out of the run. A group selected with want() may also be listed
# as its cases, the quoted names that extend its own (doppler_0 of doppler), when every one of them
# is listed.
check_groups() {
  local suite=$1 listed cpp kind name group cases case missing
  listed=" $(suite_value "$suite" SUITE_GROUPS) "
  [ "$listed" = "  " ] && return
  cpp=$(suite_value "$suite" SUITE_CPP)
  local selectors
  selectors=$(grep -ohE '\b(group|want)\("[a-z0-9_]+"\)' $cpp | sort -u)
  while IFS='(' read -r kind name; do
    name=${name//[\"()]/}
    [[ $listed == *" $name "* ]] && continue
    if [ "$kind" = want ]; then
      # a case of a listed group
      for group in $listed; do
        [[ $name == "${group}_"* ]] && grep -qx "want(\"$group\")" <<<"$selectors" && continue 2
      done
      # a group listed as all of its cases
      cases=$(grep -ohE "\"${name}_[a-z0-9_]+\"" $cpp | tr -d '"' | sort -u)
      missing=0
      for case in $cases; do
        [[ $listed == *" $case "* ]] || missing=1
      done
      [ -n "$cases" ] && [ "$missing" -eq 0 ] && continue
    fi
    echo "FAIL $suite/groups: group $name of $cpp runs in no job of SUITE_GROUPS"
  done <<<"$selectors"
  for group in $listed; do
    grep -qE "^(group|want)\(\"$group\"\)$" <<<"$selectors" && continue
    name=$(grep -oE "^want\(\"[a-z0-9]+(_[a-z0-9]+)*\"\)$" <<<"$selectors" | tr -d '"()' | sed 's/^want//' |
      while read -r selector; do [[ $group == "${selector}_"* ]] && echo "$selector"; done | head -1)
    if [ -z "$name" ] || ! grep -q "\"$group\"" $cpp; then
      echo "FAIL $suite/groups: SUITE_GROUPS lists $group, which $cpp does not select"
    elif [[ $listed == *" $name "* ]]; then
      echo "FAIL $suite/groups: SUITE_GROUPS lists both $name and its case $group"
    fi
  done
}

# each run reads its own job list, because runs of other suites can share the folder
job_list="$out_root/jobs.$$.txt"
for suite in "$@"; do
  suite_jobs "$suite"
done >"$job_list"
cp "$job_list" "$out_root/jobs.txt"
xargs -P "$jobs" -I{} bash -c 'with_slot run_job "$1" "$2"' _ {} "$out_root" <"$job_list"
rm -f "$job_list"

# The groups of one suite each run the program's common opening checks, whose verdicts are
# merged into one (failed when any group failed it) so that the count matches a single run.
merge_verdicts() {
  awk -v groups="$1" '
    $1 == "END" { next }
    {
      name = $2
      sub(/:.*/, "", name)
      count++
      line[count] = $0
      key[count] = name
      if (!((name, FILENAME) in seen)) {
        seen[name, FILENAME] = 1
        files[name]++
      }
    }
    END {
      for (n = 1; n <= count; n++) {
        name = key[n]
        if (groups > 1 && files[name] == groups) {
          if (name in first) {
            if (line[n] ~ /^FAIL/ && line[first[name]] ~ /^PASS/) line[first[name]] = line[n]
            drop[n] = 1
            continue
          }
          first[name] = n
        }
      }
      for (n = 1; n <= count; n++) if (!(n in drop)) print line[n]
    }' "${@:2}"
}

passed=0
failed=0
known_failed=0
for suite in "$@"; do
  files=()
  while read -r job; do
    name=${job/:/.}
    # a job whose runner was stopped before its end counts as failed
    if ! grep -qx "END" "$out_root/$name.verdicts" 2>/dev/null; then
      echo "FAIL $name/incomplete"
      failed=$((failed + 1))
    fi
    [ -f "$out_root/$name.verdicts" ] && files+=("$out_root/$name.verdicts")
  done < <(suite_jobs "$suite")
  while read -r verdict name; do
    name=${name%%:*}
    echo "$verdict $name"
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    elif grep -qx "$name" "$known" 2>/dev/null; then
      known_failed=$((known_failed + 1))
    else
      failed=$((failed + 1))
      case $name in
        */build) tail -20 "$out_root/${name%/build}.build.log" ;;
        */exit | */no-result) tail -5 "$out_root/${name%/*}.log" ;;
      esac
    fi
  done < <([ ${#files[@]} -gt 0 ] && merge_verdicts "${#files[@]}" "${files[@]}"; check_groups "$suite")
done

# build and run times of each suite, model builds counted in the job that made them; a suite run
# in groups gives its longest group as the run's wall time
for suite in "$@"; do
  suite_jobs "$suite" | while read -r job; do
    name=${job/:/.}
    # the times are the last line, after any message of a stopped job
    read -r build_wall build_user build_system < <(tail -1 "$out_root/$name.build.time" 2>/dev/null)
    read -r run_wall run_user run_system < <(tail -1 "$out_root/$name.run.time" 2>/dev/null)
    echo "${build_wall:-0} ${build_user:-0} ${build_system:-0} ${run_wall:-0} ${run_user:-0} ${run_system:-0} ${job#"$suite"}"
    unset build_wall build_user build_system run_wall run_user run_system
  done | awk -v suite="$suite" '
    NF == 7 {
      printf "  group %s: run %.0f s, cpu %.0f s\n", substr($7, 2), $4, $5 + $6
    }
    {
      bw = $1 > bw ? $1 : bw
      bc += $2 + $3
      rc += $5 + $6
      if ($4 > rw) {
        rw = $4
        longest = substr($7, 2)
      }
      jobs++
    }
    END {
      printf "suite %s: wall %.0f s, cpu %.0f s (build %.0f s, cpu %.0f s; run %.0f s, cpu %.0f s", suite, bw + rw,
        bc + rc, bw, bc, rw, rc
      if (jobs > 1) printf "; %d groups, longest %s", jobs, longest
      print ")"
    }'
done
if [ "$known_failed" -gt 0 ]; then
  echo "known failures (listed in doc/known_issues.rst): $known_failed"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
