#!/usr/bin/env bash
# runs every task of every proof in dv/formal/*/*.sby; an undecided or failed task fails the target
set -u
out_root=$(realpath -m "$1")
passed=0
failed=0
mkdir -p "$out_root"
shopt -s nullglob
for sby in dv/formal/*/*.sby; do
  dir=$(dirname "$sby")
  base=$(basename "$sby" .sby)
  tasks=$(cd "$dir" && sby --dumptasks "$base.sby" 2>/dev/null)
  [ -n "$tasks" ] || tasks="-"
  for task in $tasks; do
    name="$(basename "$dir")/$base"
    [ "$task" = "-" ] && task=""
    work="$out_root/$(basename "$dir")_${base}${task:+_$task}"
    rm -rf "$work"
    if (cd "$dir" && timeout 1800 sby -f -d "$work" "$base.sby" $task >"$work.log" 2>&1) &&
      grep -q "DONE (PASS" "$work.log"; then
      echo "PASS formal/$name${task:+/$task}"
      passed=$((passed + 1))
    else
      echo "FAIL formal/$name${task:+/$task} (see $work.log)"
      tail -3 "$work.log"
      failed=$((failed + 1))
    fi
  done
done
if [ $((passed + failed)) -eq 0 ]; then
  echo "FAIL formal/none: no proof found"
  failed=1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
