#!/bin/sh
set -u

unit=$1
dir=$2
logs=$dir/logs/asap7/$unit/base
reports=$dir/reports/asap7/$unit/base
status=0

route_log=$logs/5_2_route.log
if [ ! -f "$route_log" ]; then
  echo "$unit: no route log"
  exit 1
fi
violations=$(grep "DRT-0199" "$route_log" | tail -n 1 | sed 's/.*= *//; s/[^0-9]//g')
drc_lines=$(wc -l < "$reports/5_route_drc.rpt" 2>/dev/null || echo missing)
if [ "$violations" != "0" ] || [ "$drc_lines" != "0" ]; then
  echo "$unit: router violations $violations, report lines $drc_lines"
  status=1
fi

corner_report=$reports/corner_report.txt
if [ ! -f "$corner_report" ]; then
  echo "$unit: no corner report"
  exit 1
fi
while read -r word corner setup_word setup hold_word hold; do
  [ "$word" = "corner" ] || continue
  echo "$unit: corner $corner setup $setup ps hold $hold ps"
  if awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s < 0 || h < 0) }'; then
    status=1
  fi
done < "$corner_report"
if [ "$(grep -c '^corner' "$corner_report")" -lt 2 ]; then
  echo "$unit: fewer than two corners timed"
  status=1
fi

unrouted=$(awk '/^signal_nets/ { print $4 }' "$corner_report")
if [ "$unrouted" != "0" ]; then
  echo "$unit: unrouted nets $unrouted"
  status=1
fi

port_line=$(grep '^ports ' "$corner_report")
if [ -z "$port_line" ]; then
  echo "$unit: no port delay figures"
  status=1
else
  set -- $port_line
  echo "$unit: $2 ports, $4 without a minimum delay, $6 without a maximum delay"
  if [ "$4" != "0" ] || [ "$6" != "0" ]; then
    status=1
  fi
fi

echo "$unit: router violations $violations, unrouted nets $unrouted, $( [ $status -eq 0 ] && echo PASS || echo FAIL)"
exit $status
