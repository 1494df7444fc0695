#!/usr/bin/env bash
# sign-off checks of a finished layout
set -u
work=$1
block=$2
reports="$work/reports/asap7/$block/base"
logs="$work/logs/asap7/$block/base"
results="$work/results/asap7/$block/base"
status=0
fail() {
  echo "FAIL pnr $block: $1"
  status=1
}

# one numeric metric from a flow json, one key per line
metric() {
  local value
  value=$(sed -n "s/^[[:space:]]*\"$2\": *\(-\?[0-9.e+-]*\),\?$/\1/p" "$1" 2>/dev/null | tail -1)
  if [ -z "$value" ]; then
    fail "$2 not found in $(basename "$1")"
    value="?"
  fi
  eval "$3=\$value"
}

if [ ! -f "$results/6_final.odb" ] || [ ! -f "$logs/6_report.json" ]; then
  echo "FAIL pnr $block: no final result"
  exit 1
fi

metric "$logs/6_report.json" finish__design__instance__count__stdcell cells
metric "$logs/6_report.json" finish__design__instance__count__macros macros
metric "$logs/6_report.json" finish__design__instance__area area
metric "$logs/5_2_route.json" detailedroute__route__drc_errors drc
if [ "$drc" != "?" ] && [ "$drc" != 0 ]; then
  fail "$drc router DRC violations"
fi
if [ ! -f "$results/5_2_route.odb" ] || grep -q "unrouted nets" "$logs/5_2_route.log"; then
  fail "nets left unrouted by the router"
fi

# every line of the corner report is a corner, a check and a slack, except
# the count of signal nets without wires
corners="$reports/6_corners.rpt"
figures=""
unrouted="?"
if [ ! -f "$corners" ]; then
  fail "no corner report"
else
  while read -r line; do
    if [[ "$line" =~ ^nets\ ([0-9]+)\ unrouted\ ([0-9]+)$ ]]; then
      unrouted=${BASH_REMATCH[2]}
      if [ "$unrouted" != 0 ]; then
        fail "$unrouted of ${BASH_REMATCH[1]} signal nets unrouted"
      fi
      continue
    fi
    # a block without reset flops has no recovery or removal check
    if [[ "$line" =~ ^([A-Z]+)\ (recovery|removal)\ no_clear_pins$ ]]; then
      figures="$figures ${BASH_REMATCH[1]} ${BASH_REMATCH[2]} none"
      continue
    fi
    if [[ ! "$line" =~ ^([A-Z]+)\ (setup|hold|recovery|removal)\ (-?[0-9]+\.[0-9])$ ]]; then
      fail "unparsed line in 6_corners.rpt: '$line'"
      continue
    fi
    figures="$figures ${BASH_REMATCH[1]} ${BASH_REMATCH[2]} ${BASH_REMATCH[3]}"
    if [[ "${BASH_REMATCH[3]}" == -* ]]; then
      fail "negative ${BASH_REMATCH[2]} slack at ${BASH_REMATCH[1]}"
    fi
  done <"$corners"
  for expected in "WC setup" "WC hold" "WC recovery" "WC removal" \
    "BC setup" "BC hold" "BC recovery" "BC removal"; do
    if [[ "$figures" != *"$expected "* ]]; then
      fail "$expected missing from 6_corners.rpt"
    fi
  done
  if [ "$unrouted" = "?" ]; then
    fail "net count missing from 6_corners.rpt"
  fi
fi

# span of the clock tree at each corner, which the port delays refer to
latency=""
for corner in WC BC; do
  span=$(awk '/^rise -> rise/ {rise = 1} rise && /^ *-?[0-9.]+ +-?[0-9.]+ latency$/ {print $1 "-" $2; exit}' \
    "$reports/6_clock_latency_$corner.rpt" 2>/dev/null)
  if [ -z "$span" ]; then
    fail "clock latency missing for $corner"
    span="?"
  fi
  latency="$latency $corner $span"
done

echo "pnr $block: cells $cells macros $macros area_um2 $area drc $drc unrouted $unrouted slack_ps$figures clock_latency_ps$latency"
[ "$status" -eq 0 ] && echo "PASS pnr $block"
exit $status
