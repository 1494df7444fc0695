#!/usr/bin/env bash
# checks a finished layout: every net routed, no router DRC violation, no negative slack
set -u
work=$1
block=$2
reports="$work/reports/asap7/$block/base"
logs="$work/logs/asap7/$block/base"
status=0
finish="$reports/6_finish.rpt"
if [ ! -f "$finish" ]; then
  echo "FAIL pnr $block: no final report"
  exit 1
fi
drc=$(grep -h "Number of violations" "$logs"/5_2_route.log 2>/dev/null | tail -1 | awk '{print $NF}' | tr -d .)
if [ -z "$drc" ]; then
  echo "FAIL pnr $block: router violation count not found"
  status=1
elif [ "$drc" != 0 ]; then
  echo "FAIL pnr $block: $drc router DRC violations"
  status=1
fi
if grep -q "slack (VIOLATED)" "$finish"; then
  echo "FAIL pnr $block: negative slack in $finish"
  status=1
fi
if ! grep -q "slack (MET)" "$finish"; then
  echo "FAIL pnr $block: no slack figure in $finish"
  status=1
fi
[ "$status" -eq 0 ] && echo "PASS pnr $block"
exit $status
