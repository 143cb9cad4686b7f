#!/bin/bash
# Cells, area and worst setup slack of synthesized units: syn/report.sh [--layout] <flow folder>...
layout=0
if [ "${1:-}" = --layout ]; then
  layout=1
  shift
fi
[ $# -gt 0 ] || { echo "usage: syn/report.sh [--layout] <flow folder>..."; exit 2; }

status=0
printf '%-16s %9s %12s %11s %13s\n' unit cells "area um2" "slack ps" "neg. sum ps"
for dir in "$@"; do
  unit=$(basename "$dir")
  reports=$dir/reports/asap7/$unit/base
  cells=$(awk '$3 == "cells" { print $1; exit }' "$reports/synth_stat.txt" 2>/dev/null)
  area=$(sed -n "s/.*Chip area for module .*: \([0-9.]*\).*/\1/p" "$reports/synth_stat.txt" 2>/dev/null |
    head -1)
  slack=$(awk '/^worst slack/ { print $NF }' "$reports/synth_timing.txt" 2>/dev/null)
  tns=$(awk '/^tns/ { print $NF }' "$reports/synth_timing.txt" 2>/dev/null)
  if [ -z "$cells" ] || [ -z "$area" ] || [ -z "$slack" ] || [ -z "$tns" ]; then
    echo "$unit: synthesis or timing report missing in $reports"
    status=1
    continue
  fi
  printf '%-16s %9s %12.0f %11s %13s\n' "$unit" "$cells" "$area" "$slack" "$tns"

  # Layout figures
  if [ $layout -eq 1 ]; then
    if [ -s "$reports/6_finish.rpt" ]; then
      grep -h "^worst slack\|^tns\|violations" "$reports/6_finish.rpt" "$dir"/logs/asap7/"$unit"/base/*route*.log
    else
      echo "$unit: no finish report"
      status=1
    fi
  fi
done
exit $status
