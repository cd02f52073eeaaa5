#!/bin/bash
# Flow figures of one block
set -euo pipefail

work=$1
design=$2
stage=$3
reports=$work/reports/asap7/$design/base
logs=$work/logs/asap7/$design/base

# Fail on any missing report
need() {
  if [ ! -s "$1" ]; then
    echo "report: $1 is missing" >&2
    exit 1
  fi
}

# Print cell count and area after synthesis
need "$reports/synth_stat.txt"
awk -v design="$design" '
  /^=== design hierarchy ===/ { hierarchy = 1 }
  /Chip area for (top )?module/ { area = $NF }
  /^ *[0-9]+ +[0-9.E+e-]* *cells$/ && (cells == "" || (hierarchy && !total)) {
    cells = $1
    total = hierarchy
  }
  /Number of cells:/ && cells == "" { cells = $NF }
  END {
    if (cells == "" || area == "") { print "report: no cell count or area for " design > "/dev/stderr"; exit 1 }
    printf "report: %s synthesis %s cells, %s um2\n", design, cells, area
  }' "$reports/synth_stat.txt"

# Print slack and the worst paths of this stage
timing=$reports/spw_timing_$stage.rpt
need "$timing"
grep -E '^(worst|total)' "$timing" | sed "s/^/report: $design $stage /"
grep '^path setup WC' "$timing" | sed -n 1,5p | sed "s/^path /report: /"
grep '^insertion' "$timing" | sed "s/^/report: $design $stage /" || true

# Print the router's last violation count after detailed route
if [ "$stage" = 6_final ]; then
  need "$logs/5_2_route.log"
  awk '/Number of violations/ { count = $NF; gsub(/[^0-9]/, "", count) }
    END {
      if (count == "") { print "report: no violation count in the route log" > "/dev/stderr"; exit 1 }
      printf "report: router violations %s\n", count
    }' "$logs/5_2_route.log"
fi

# Fail a routed block with negative slack, router violations or a net left unrouted
if [ "$stage" = 6_final ]; then
  unrouted=$(awk '$1 == "unrouted" && $2 == "nets" { print $3 }' "$timing")
  echo "report: unrouted nets ${unrouted:-missing}"
  if [ "$unrouted" != 0 ]; then
    echo "report: $design has unrouted nets or no count of them" >&2
    exit 1
  fi
  for check in setup hold; do
    for corner in WC BC; do
      slack=$(awk -v check=$check -v corner=$corner '$1 == "worst" && $2 == check && $4 == corner { print $5 }' "$timing")
      if ! [[ "$slack" =~ ^-?[0-9.]+$ ]]; then
        echo "report: $design has no worst $check slack at $corner" >&2
        exit 1
      fi
    done
  done
  if awk '$1 == "worst" && $NF + 0 < 0 { bad = 1 } END { exit !bad }' "$timing"; then
    echo "report: $design has negative slack" >&2
    exit 1
  fi
  violations=$(awk '/Number of violations/ { count = $NF; gsub(/[^0-9]/, "", count) } END { print count }' "$logs/5_2_route.log")
  if [ "$violations" != 0 ]; then
    echo "report: $design has router violations" >&2
    exit 1
  fi
fi
