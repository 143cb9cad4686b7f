#!/bin/bash
# Sign-off figures of flow runs, failing on a miss: syn/report.sh [--layout] <flow folder>...
layout=0
if [ "${1:-}" = --layout ]; then
  layout=1
  shift
fi
[ $# -gt 0 ] || { echo "usage: syn/report.sh [--layout] <flow folder>..."; exit 2; }

status=0
number='^-?[0-9]+$'
if [ $layout -eq 1 ]; then
  last="DRC routed"
else
  last="reg-reg"
fi
echo "slack / negative sum in ps"
printf '%-16s %7s %9s %15s %15s %15s %15s  %s\n' unit cells "area um2" "setup WC" "setup BC" \
  "hold WC" "hold BC" "$last"

for dir in "$@"; do
  unit=$(basename "$dir")
  reports=$dir/reports/asap7/$unit/base
  logs=$dir/logs/asap7/$unit/base
  misses=()
  declare -A slack=() tns=()
  other=""

  # A hierarchical run lists each module, then the whole design under its hierarchy heading
  cells=$(awk '/=== design hierarchy ===/ { whole = 1 } $3 == "cells" { n = $1; if (whole) exit }
    END { print n }' "$reports/synth_stat.txt" 2>/dev/null)
  area=$(sed -n "s/.*Chip area for \(top \)\{0,1\}module .*: \([0-9.]*\).*/\2/p" \
    "$reports/synth_stat.txt" 2>/dev/null | tail -1)
  [ -n "$cells" ] && [ -n "$area" ] || misses+=("no synthesis report")

  if [ $layout -eq 1 ]; then
    timing=$reports/6_signoff_timing.txt
  else
    timing=$reports/synth_timing.txt
  fi
  [ -s "$timing" ] || misses+=("no timing report $timing")

  # Every line of the timing report must be understood
  while read -r line; do
    read -r check corner word1 value1 word2 value2 <<< "$line"
    if [[ "$check $corner" =~ ^(setup|hold)\ (WC|BC)$ ]] && [ "$word1 $word2" = "slack tns" ] &&
      [[ "$value1" =~ $number|^none$ ]] && [[ "$value2" =~ $number|^none$ ]]; then
      slack[$check.$corner]=$value1
      tns[$check.$corner]=$value2
    elif [ $layout -eq 0 ] && [[ "$line" =~ ^reg-to-reg\ slack\ (-?[0-9]+|none)$ ]]; then
      other=${BASH_REMATCH[1]}
    elif [ $layout -eq 1 ] && [[ "$line" =~ ^routed\ ([01])$ ]]; then
      routed=${BASH_REMATCH[1]}
    else
      misses+=("unparsed line in $timing: $line")
    fi
  done < <(cat "$timing" 2>/dev/null)

  # Before placement the clock is ideal and no hold buffer is placed yet, so hold is
  # judged on a layout only
  checks="setup"
  [ $layout -eq 1 ] && checks="setup hold"
  for check in setup hold; do
    for corner in WC BC; do
      key=$check.$corner
      if [ -z "${slack[$key]:-}" ]; then
        misses+=("no $check slack at $corner")
      elif [[ " $checks " == *" $check "* ]] &&
        { [[ "${slack[$key]}" == -* ]] || [[ "${tns[$key]}" == -* ]]; }; then
        misses+=("$check slack ${slack[$key]} ps, negative sum ${tns[$key]} ps at $corner")
      fi
    done
  done

  # Router violations and unrouted nets
  if [ $layout -eq 1 ]; then
    drc=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9]*\).*/\1/p' \
      "$logs/5_2_route.json" 2>/dev/null)
    if ! [[ "$drc" =~ $number ]]; then
      misses+=("no router DRC count in $logs/5_2_route.json")
    elif [ "$drc" -ne 0 ]; then
      misses+=("$drc router DRC violations")
    fi
    if [ "${routed:-}" != 1 ]; then
      misses+=("unrouted nets")
    fi
    other="${drc:-?} ${routed:-?}"
  elif [ -z "$other" ]; then
    misses+=("no register-to-register slack")
  fi

  printf '%-16s %7s %9.0f' "$unit" "${cells:-?}" "${area:-0}"
  for key in setup.WC setup.BC hold.WC hold.BC; do
    printf ' %15s' "${slack[$key]:-?} / ${tns[$key]:-?}"
  done
  printf '  %s\n' "$other"
  for miss in "${misses[@]}"; do
    echo "  FAIL $unit: $miss"
    status=1
  done
  unset slack tns routed
done
exit $status
