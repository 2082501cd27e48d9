# =============================================================================
# size.awk : standard cells per unit from a Yosys hierarchy table
# =============================================================================

# The last "design hierarchy" table of the log counts each instance's own
# cells; a unit's rows are its instance and the deeper rows below it.
/=== design hierarchy ===/ {
  delete cells; delete inst; delete order
  units = 0; top = 0; sum = 0; table_on = 1
  next
}

table_on && /^ +[0-9]+ +[A-Za-z_]/ {
  count = $1 + 0
  name = $2
  match($0, /^ +[0-9]+ +/)
  deep = (substr($0, RLENGTH - 1, 2) == "  ")
  if (name !~ /\$/) { top = count; next }
  sub(/\$.*/, "", name)
  if (!deep) {
    unit = name
    if (!(unit in inst)) order[++units] = unit
    inst[unit]++
  }
  cells[unit] += count
  sum += count
  next
}

table_on && /^$/ && top { table_on = 0 }

END {
  if (top == 0) { print "size: no design hierarchy table in the log"; exit 1 }
  printf "%-14s %9s %8s\n", "unit", "instances", "cells"
  for (i = 1; i <= units; i++) printf "%-14s %9d %8d\n", order[i], inst[order[i]], cells[order[i]]
  printf "%-14s %9s %8d\n", "csw_top glue", "", top - sum
  printf "%-14s %9s %8d\n", "total", "", top
}
