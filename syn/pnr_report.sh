#!/usr/bin/env bash
# Summarize one unit layout from the flow's reports
set -uo pipefail
work=$1
unit=$2
logs=$work/logs/asap7/$unit/base
reports=$work/reports/asap7/$unit/base
status=0

fail() {
  echo "pnr_report: $unit: $1"
  status=1
}

# Read a number from a JSON metrics file
metric() {
  python3 -c 'import json, sys
value = json.load(open(sys.argv[1])).get(sys.argv[2])
print("" if value is None else value)' "$1" "$2" 2> /dev/null
}

# Check that every report exists
for file in "$reports/synth_stat.txt" "$logs/5_2_route.log" "$logs/6_report.json" \
  "$reports/6_routed_nets.rpt" "$reports"/6_{setup,hold}_{WC,BC}.rpt; do
  [[ -s $file ]] || fail "missing $file"
done

# Count cells after synthesis, and cells, macros and area at the end
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' "$reports/synth_stat.txt" 2> /dev/null)
placed=$(metric "$logs/6_report.json" finish__design__instance__count)
macros=$(metric "$logs/6_report.json" finish__design__instance__count__macros)
area=$(metric "$logs/6_report.json" finish__design__instance__area)
[[ $cells =~ ^[0-9]+$ ]] || fail "cell count unparsed"
[[ $placed =~ ^[0-9]+$ && $macros =~ ^[0-9]+$ ]] || fail "placed cell count unparsed"
[[ $area =~ ^[0-9.]+$ ]] || fail "area unparsed"

# Take the violation count of the router's last iteration
drc=$(grep -E "Number of violations = " "$logs/5_2_route.log" 2> /dev/null | tail -1 | awk '{print $NF}' | tr -d '.')
[[ $drc =~ ^[0-9]+$ ]] || fail "router violation count unparsed"
[[ $drc =~ ^[0-9]+$ && $drc -ne 0 ]] && fail "$drc router violations"

# Compare routed nets with the nets that need a route
read -r nets routed < <(awk '/^signal nets/ {print $3, $5}' "$reports/6_routed_nets.rpt" 2> /dev/null)
if [[ ${nets:-} =~ ^[0-9]+$ && ${routed:-} =~ ^[0-9]+$ ]]; then
  [[ $routed -eq $nets ]] || fail "$((nets - routed)) of $nets nets unrouted"
else
  fail "routed nets unparsed"
fi

# Take the worst slack over the path groups of each check and corner
declare -A slack
for check in setup hold; do
  for corner in WC BC; do
    value=$(awk '/slack \((MET|VIOLATED)\)/ {if (worst == "" || $1 < worst) worst = $1}
      END {print worst}' "$reports/6_${check}_$corner.rpt" 2> /dev/null)
    if [[ $value =~ ^-?[0-9.]+$ ]]; then
      awk "BEGIN {exit !($value < 0)}" && fail "negative $check slack $value ps at $corner"
    else
      fail "$check slack at $corner unparsed"
      value=none
    fi
    slack[$check.$corner]=$value
  done
done

[[ $status -eq 0 ]] && verdict=PASS || verdict=FAIL
echo "pnr_report: $unit cells ${cells:-none} placed ${placed:-none} macros ${macros:-none}" \
  "area ${area:-none} um2" \
  "nets ${routed:-none}/${nets:-none} drc ${drc:-none}" \
  "setup WC ${slack[setup.WC]} BC ${slack[setup.BC]}" \
  "hold WC ${slack[hold.WC]} BC ${slack[hold.BC]} ps $verdict"
exit $status
