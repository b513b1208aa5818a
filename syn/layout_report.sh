#!/usr/bin/env bash
# ============================================================================
# layout_report.sh  One summary row per routed unit
# ============================================================================
# Usage: layout_report.sh RUN...   (layout run folders, pnr-<unit>)
set -uo pipefail

status=0

row_format="| %-8s | %-28s | %6s | %9s | %5s | %4s | %3s | %8s | %8s | %8s | %8s | %-4s |\n"
printf "$row_format" Unit Parameters Cells "Area um2" "Util" Open DRC \
  "WC setup" "WC hold" "BC setup" "BC hold" Pass
printf "$row_format" | tr ' ' '-'

for run in "$@"; do
  unit=${run##*/pnr-}
  signoff=$run/signoff.rpt
  route=$run/logs/asap7/$unit/base/5_2_route.log

  # Inputs
  missing=
  [ -f "$run/params" ] || missing=" $run/params"
  for file in "$signoff" "$route"; do
    [ -s "$file" ] || missing="$missing $file"
  done
  if [ -n "$missing" ]; then
    echo "layout_report $unit: FAILED, missing$missing"
    status=1
    continue
  fi

  # Router DRC count after the last iteration
  drc=$(grep -E "Number of violations = [0-9]+" "$route" | tail -1 |
    sed -E 's/.*violations = ([0-9]+).*/\1/')
  if [ -z "$drc" ]; then
    echo "layout_report $unit: FAILED, no violation count in $route"
    status=1
    continue
  fi

  # Summary block of signoff.tcl. Every line in it must be known.
  fields=$(awk '
    /^=== signoff / { inside = 1; next }
    /^=== end$/     { if (inside) done = 1; inside = 0; next }
    !inside         { next }
    $1 ~ /^(WC|BC)$/ && $2 == "setup" && $4 == "ps" && $5 == "hold" && $7 == "ps" && NF == 7 {
      value[$1 "_setup"] = $3; value[$1 "_hold"] = $6; next
    }
    /^open nets [0-9]+$/            { value["open"] = $3; next }
    /^cells [0-9]+$/                { value["cells"] = $2; next }
    /^area [0-9.]+ um2$/            { value["area"] = $2; next }
    /^utilization [0-9.]+ %$/       { value["util"] = $2; next }
    { print "unparsed: " $0 > "/dev/stderr"; bad = 1 }
    END {
      n = split("cells area util open WC_setup WC_hold BC_setup BC_hold", key, " ")
      for (i = 1; i <= n; i++) {
        if (!(key[i] in value)) { print "missing: " key[i] > "/dev/stderr"; bad = 1 }
        line = line value[key[i]] " "
      }
      if (!done) { print "no end of summary" > "/dev/stderr"; bad = 1 }
      if (bad) exit 1
      print line
    }
  ' "$signoff")
  if [ $? -ne 0 ]; then
    echo "layout_report $unit: FAILED, see $signoff"
    status=1
    continue
  fi
  read -r cells area util open wc_setup wc_hold bc_setup bc_hold <<<"$fields"

  # Pass needs every net routed, no DRC and no negative slack
  pass=yes
  if [ "$open" != 0 ] || [ "$drc" != 0 ]; then
    pass=no
  fi
  for slack in "$wc_setup" "$wc_hold" "$bc_setup" "$bc_hold"; do
    case $slack in
      -*) pass=no ;;
    esac
  done
  [ $pass = yes ] || status=1

  params=$(cat "$run/params")
  printf "$row_format" "$unit" "${params:-full size}" "$cells" "$area" \
    "$util%" "$open" "$drc" "$wc_setup" "$wc_hold" "$bc_setup" "$bc_hold" $pass
done

exit $status
