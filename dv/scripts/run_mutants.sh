#!/usr/bin/env bash
# applies each enabled mutant to a copy of the tree and runs its suite there
set -u
out_root=$(realpath -m "$1")
table=dv/mutants/mutants.tsv
enabled=dv/mutants/enabled_units.txt
waivers=dv/mutants/waivers.txt
proofs=dv/mutants/equivalent.txt
killed=0
survived=0
broken=0
mkdir -p "$out_root"
[ -f "$table" ] || { echo "FAIL mutants: no table"; echo "0 passed, 1 failed"; exit 1; }

source "$(dirname "$0")/pool.sh"

timed_row() {
  local TIMEFORMAT="%R %U %S"
  { time run_one "$@" 2>>"$out_root/$1.err"; } 2>"$out_root/$1.time"
}
run_one() {
  local id=$1 file=$2 line=$3 suite=${4%%:*} old=$5 new=$6
  # a suite named as suite:group runs that one group of its testbench
  local group=
  [ "$4" != "$suite" ] && group=${4#*:}
  local work="$out_root/$id"
  rm -rf "$work"
  mkdir -p "$work"
  git ls-files -z | xargs -0 cp --parents -t "$work"
  local current
  current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    # the line may have moved; take the one line in the file that carries the old text
    local matches
    matches=$(awk -v text="$old" '{ line = $0; sub(/^[ \t]+/, "", line) } line == text { print NR }' "$work/$file")
    if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
      echo "GONE $id"
      return
    fi
    line=$matches
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$work/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["LINE"]) - 1
indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
lines[number] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  # a row proved equivalent is settled by running its proof again on the copy, not by a suite
  local proof
  proof=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$proofs" 2>/dev/null)
  if [ -n "$proof" ]; then
    if (export DRN_GATE="$work" DRN_PROOF="$work.proof" && eval "$proof") >"$work.log" 2>&1; then
      echo "EQUIVALENT $id"
    else
      echo "UNPROVED $id"
    fi
    return
  fi
  if ! (cd "$work" && make -s -f dv/scripts/suite.mk SUITE="$suite" OUT="$work/build/$suite") \
    >"$work.log" 2>&1; then
    echo "NOBUILD $id"
    return
  fi
  # The suite stops at its first failed test, because one failure kills the row.
  local top args limit status
  top=$(sed -n 's/^SUITE_TOP *:\?= *//p' "$work/dv/tests/$suite/suite.mk")
  args=$(sed -n 's/^SUITE_ARGS *:\?= *//p' "$work/dv/tests/$suite/suite.mk")
  limit=$(sed -n 's/^SUITE_TIMEOUT *:\?= *//p' "$work/dv/tests/$suite/suite.mk")
  cd "$work" || return
  timeout "${limit:-1800}" stdbuf -oL "$work/build/$suite/V$top" +verilator+rand+reset+2 \
    +verilator+seed+1 $args $group 2>&1 | awk '{ print } /^FAIL / { exit }' >>"$work.log"
  status=${PIPESTATUS[0]}
  # a wall-clock time-out is no kill, the testbench's cycle watchdog or an assertion is one
  if [ "$status" -eq 124 ]; then
    echo "TIMEOUT $id"
  elif grep -q "^FAIL " "$work.log" || [ "$status" -ne 0 ]; then
    echo "KILLED $id"
  else
    echo "SURVIVED $id"
  fi
}
export -f run_one with_slot timed_row
export out_root proofs

# rows of the suites with the longest time-outs start first, so that no long row is left for the end
rows=$(grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id file line unit kind suite old new; do
  if grep -qx "$unit" "$enabled" 2>/dev/null; then
    limit=$(sed -n 's/^SUITE_TIMEOUT *:\?= *//p' "dv/tests/${suite%%:*}/suite.mk" 2>/dev/null)
    printf '%s\t%s\n' "${limit:-1800}" "$id"
  fi
done | sort -s -t $'\t' -k1,1nr | cut -f2)
results=$(for row in $rows; do
  IFS=$'\t' read -r id file line unit kind suite old new < <(awk -F'\t' -v id="$row" '$1 == id' "$table")
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$suite" "$old" "$new"
done | xargs -0 -n 6 -P "${DRN_MUTANT_JOBS:-3}" bash -c 'with_slot timed_row "$@"' _)
echo "$results" | sort
while read -r verdict id; do
  case $verdict in
    KILLED) killed=$((killed + 1)) ;;
    EQUIVALENT)
      echo "equivalent $id: $(awk -F'\t' -v id="$id" '$1 == id {print $3}' "$proofs")"
      killed=$((killed + 1))
      ;;
    UNPROVED) survived=$((survived + 1)) ;;
    SURVIVED)
      if grep -q "^$id\b" "$waivers" 2>/dev/null; then
        echo "waived $id: $(grep "^$id\b" "$waivers" | cut -f2-)"
      else
        survived=$((survived + 1))
      fi
      ;;
    NOBUILD | GONE | TIMEOUT) broken=$((broken + 1)) ;;
  esac
done <<<"$results"
[ "$broken" -gt 0 ] && echo "rows that do not build, time out or whose line is gone: $broken"

# build and run time of each row
for row in $rows; do
  read -r wall user system < <(tail -1 "$out_root/$row.time" 2>/dev/null)
  awk -v row="$row" -v wall="${wall:-0}" -v cpu="${user:-0} ${system:-0}" \
    'BEGIN { split(cpu, part, " "); printf "row %s: wall %.0f s, cpu %.0f s\n", row, wall, part[1] + part[2] }'
  unset wall user system
done
echo "$killed passed, $((survived + broken)) failed"
[ $((survived + broken)) -eq 0 ]
