# =============================================================================
# size.awk : cells and flops per unit from Yosys statistics
# =============================================================================

# Each module section of `stat` gives the module's own cells by type and its
# submodules with instance counts. A unit's figures are its own counts plus
# those of its submodules, multiplied by instance counts down the hierarchy.
# Sections of a later `stat` replace those of an earlier one.

# Module sections
/^=== .* ===$/ {
  name = $2
  section = (name != "design" && name != "hierarchy") ? name : ""
  in_sub = 0
  if (section != "") {
    seen[section] = 1
    own_cells[section] = 0
    own_flops[section] = 0
    latches[section] = 0
    child_list[section] = ""
  }
  table = ($0 ~ /design hierarchy/)
  if (table) table_flops = 0
  next
}

section != "" && /^ +[0-9]+ cells$/ { own_cells[section] = $1 + 0; next }
section != "" && /^ +[0-9]+ submodules$/ { in_sub = 1; next }

section != "" && in_sub && /^ +[0-9]+ +[^ ]+$/ {
  child_list[section] = child_list[section] " " $2
  child_count[section, $2] = $1 + 0
  next
}

# Generic flop cells; latches and asynchronous-load flops must not appear
section != "" && /^ +[0-9]+ +\$_(DFF|DFFE|SDFF|SDFFE|SDFFCE|DFFSR|DFFSRE)_/ {
  own_flops[section] += $1
  next
}
section != "" && /^ +[0-9]+ +\$_(ALDFF|ALDFFE|DLATCH|DLATCHSR|SR)_/ {
  latches[section] += $1
  next
}

# The last hierarchy table: the whole design's cells and flops
table && /^ +[0-9]+ +csw_top$/ { table_total = $1 + 0; next }
table && /^ +[0-9]+ +\$_(DFF|DFFE|SDFF|SDFFE|SDFFCE|DFFSR|DFFSRE)_/ { table_flops += $1; next }

function total_cells(m,    n, i, list, sum) {
  sum = own_cells[m]
  n = split(child_list[m], list, " ")
  for (i = 1; i <= n; i++) sum += child_count[m, list[i]] * total_cells(list[i])
  return sum
}

function total_flops(m,    n, i, list, sum) {
  sum = own_flops[m]
  n = split(child_list[m], list, " ")
  for (i = 1; i <= n; i++) sum += child_count[m, list[i]] * total_flops(list[i])
  return sum
}

END {
  if (!("csw_top" in seen) || table_total == 0) {
    print "size: no module statistics or design hierarchy table in the log"
    exit 1
  }
  if (total_cells("csw_top") != table_total) {
    print "size: module sections give " total_cells("csw_top") " cells, the hierarchy table " table_total
    exit 1
  }
  if (total_flops("csw_top") != table_flops) {
    print "size: module sections give " total_flops("csw_top") " flops, the hierarchy table " table_flops
    exit 1
  }
  bad = 0
  for (m in latches) if (latches[m] > 0) { print "size: " latches[m] " latch or asynchronous-load cells in " m; bad = 1 }
  if (bad) exit 1

  n = split(child_list["csw_top"], list, " ")
  units = 0
  for (i = 1; i <= n; i++) {
    unit = list[i]
    sub(/\$.*/, "", unit)
    if (!(unit in inst)) order[++units] = unit
    count = child_count["csw_top", list[i]]
    inst[unit]  += count
    cells[unit] += count * total_cells(list[i])
    flops[unit] += count * total_flops(list[i])
  }
  printf "%-14s %9s %8s %8s\n", "unit", "instances", "cells", "flops"
  for (i = 1; i <= units; i++) {
    printf "%-14s %9d %8d %8d\n", order[i], inst[order[i]], cells[order[i]], flops[order[i]]
  }
  printf "%-14s %9s %8d %8d\n", "csw_top glue", "", own_cells["csw_top"], own_flops["csw_top"]
  printf "%-14s %9s %8d %8d\n", "total", "", total_cells("csw_top"), total_flops("csw_top")
}
