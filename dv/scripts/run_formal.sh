#!/usr/bin/env bash
# runs every proof in dv/formal/*/*.sby; an undecided or failed proof fails the target
set -u
out_root=$(realpath -m "$1")
root=$(pwd)
passed=0
failed=0
mkdir -p "$out_root"
shopt -s nullglob
for sby in dv/formal/*/*.sby; do
  name=$(basename "$(dirname "$sby")")/$(basename "$sby" .sby)
  work="$out_root/${name//\//_}"
  rm -rf "$work"
  if (cd "$(dirname "$sby")" && timeout 1800 sby -f -d "$work" "$(basename "$sby")" >"$work.log" 2>&1) &&
    grep -q "DONE (PASS" "$work.log"; then
    echo "PASS formal/$name"
    passed=$((passed + 1))
  else
    echo "FAIL formal/$name (see $work.log)"
    tail -5 "$work.log"
    failed=$((failed + 1))
  fi
done
if [ $((passed + failed)) -eq 0 ]; then
  echo "FAIL formal/none: no proof found"
  failed=1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
