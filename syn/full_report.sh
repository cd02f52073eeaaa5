#!/bin/bash
# Cell table and stitched timing of the full design
set -euo pipefail

flow=$1
shift
units=("$@")
top_reports=$flow/spw_vpu_full/reports/asap7/spw_vpu/base

# Fail on any missing report
need() {
  if [ ! -s "$1" ]; then
    echo "full: $1 is missing" >&2
    exit 1
  fi
}

# Print the cells and area of each kept module, then the block's total
cell_table() {
  awk -v unit="$1" '
    /^=== design hierarchy ===/ { hierarchy = 1; next }
    /^=== .* ===$/ { module = $2; next }
    /Chip area for module/ {
      name = $0; sub(/.*module .\\?/, "", name); sub(/.: .*$/, "", name)
      area[name] = $NF
    }
    /Chip area for top module/ { total_area = $NF }
    /^ +[0-9]+ +([0-9.Ee+-]+ +)?cells$/ {
      if (hierarchy) { if (total == "") total = $1 }
      else if (!(module in cells)) { cells[module] = $1; order[++count] = module }
    }
    END {
      for (i = 1; i <= count; i++) {
        module = order[i]
        if (module == unit) continue
        split(module, part, "$")
        instance = part[2]; sub("^" unit "\\.", "", instance)
        printf "full: cells %s/%s (%s) %s, %s um2\n", unit, instance, part[1], cells[module], area[module]
      }
      if (count > 1) printf "full: cells %s glue %s, %s um2\n", unit, cells[unit], area[unit]
      if (total == "") { total = cells[unit]; total_area = area[unit] }
      if (total_area == "") total_area = area[unit]
      printf "full: cells %s total %s, %s um2\n", unit, total, total_area
    }' "$2"
}

for unit in "${units[@]}"; do
  stat=$flow/$unit/reports/asap7/$unit/base/synth_stat.txt
  need "$stat"
  cell_table "$unit" "$stat"
done
need "$top_reports/synth_stat.txt"
cell_table spw_vpu "$top_reports/synth_stat.txt"

# Print the stitched slack and the worst paths of each corner
timing=$top_reports/spw_timing_stitched.rpt
need "$timing"
grep '^worst' "$timing" | sed 's/^/full: stitched /'
for corner in WC BC; do
  grep "^path setup $corner" "$timing" | sed -n 1,10p | sed 's/^path /full: /'
done
echo "full: $(grep -c '^path setup WC slack -' "$timing" || true) listed WC endpoints and" \
  "$(grep -c '^path setup BC slack -' "$timing" || true) listed BC endpoints have negative slack"
