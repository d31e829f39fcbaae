#!/bin/sh
# cells of each unit from the hierarchical statistics, the macros, and the
# worst slack and failing endpoints of each unit from the endpoint report
reports="$1"
for report in synth_stat.txt endpoints.txt; do
  if [ ! -s "$reports/$report" ]; then
    echo "error: $reports/$report is missing" >&2
    exit 1
  fi
done

echo "unit cells area"
awk '/design hierarchy/ { inside = 1; next }
     inside && /wires$/ { exit }
     inside && /\$mhn_slice\./ {
       name = $3; sub(/.*\$mhn_slice\./, "", name); split(name, part, ".")
       cells[part[1]] += $1; area[part[1]] += $2
     }
     END { for (unit in cells) printf "%s %d %.0f\n", unit, cells[unit], area[unit] }' \
  "$reports/synth_stat.txt" | sort -k2 -n -r
awk '/design hierarchy/ { inside = 1; next }
     inside && /cells$/ { print "total", $1; print "macro count"; macros = 1; next }
     macros && /fake(ram|regfile)/ { print $3, $1 }
     macros && /submodules$/ { exit }' "$reports/synth_stat.txt"

echo "unit worst_slack failing_endpoints"
awk '$NF == "(VIOLATED)" || $NF == "(MET)" {
       unit = $1; sub(/[\/.].*/, "", unit); if ($1 !~ /^u_/) unit = "port"
       slack = $(NF - 1)
       if (!(unit in worst) || slack < worst[unit]) worst[unit] = slack
       if ($NF == "(VIOLATED)") failing[unit]++
     }
     END { for (unit in worst) printf "%s %s %d\n", unit, worst[unit], failing[unit] }' \
  "$reports/endpoints.txt" | sort -k2 -n
