#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh : pass or fail one unit from its flow reports
# =============================================================================
#
# Usage: pnr_check.sh <flow work directory> <design nickname>

set -uo pipefail

work=$1
name=$2
reports=$work/reports/asap7/$name/base
logs=$work/logs/asap7/$name/base
failed=0

fail() {
  echo "pnr $name: $*"
  failed=1
}

# Value of one key in a flow metrics file, empty when missing
metric() {
  sed -n "s/^[[:space:]]*\"$2\": *\([^,]*\),*$/\1/p" "$1" 2>/dev/null | tail -1 | tr -d '"'
}

# -----------------------------------------------------------------------------
# Timing at both corners
# -----------------------------------------------------------------------------

# The final report gives the worst setup slack over every corner, and its
# worst paths are taken over every corner too, each named with its corner.
# The power section lists every corner that the report was run with.
final=$reports/6_finish.rpt
path() {
  awk -v section="report_checks -path_delay $1" -v field="$2" '
    $0 ~ section "$" { on = 1 }
    on && field == "corner" && /^Corner:/ { print $2; exit }
    on && field == "slack" && /slack \(/ { print $1; exit }' "$final" 2>/dev/null
}
setup=$(sed -n 's/^worst slack max //p' "$final" 2>/dev/null)
setup_corner=$(path max corner)
hold=$(path min slack)
hold_corner=$(path min corner)
[ -n "$setup" ] || fail "no worst setup slack in $final"
[ -n "$hold" ] || fail "no worst hold path in $final"
for corner in WC BC; do
  grep -q "^Corner: $corner$" "$final" 2>/dev/null || fail "corner $corner missing from $final"
done
awk -v s="${setup:-x}" 'BEGIN { exit !(s ~ /^-?[0-9.]+$/ && s >= 0) }' \
  || fail "negative or unreadable setup slack: ${setup:-none}"
awk -v s="${hold:-x}" 'BEGIN { exit !(s ~ /^-?[0-9.]+$/ && s >= 0) }' \
  || fail "negative or unreadable hold slack: ${hold:-none}"

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

route_log=$logs/5_2_route.log
drc=$(sed -n 's/.*Number of violations = \([0-9]*\)\..*/\1/p' "$route_log" 2>/dev/null | tail -1)
[ -n "$drc" ] || fail "no violation count in $route_log"
[ "${drc:-1}" = 0 ] || fail "router reports ${drc:-unknown} DRC violations"
[ -f "$reports/5_route_drc.rpt" ] || fail "no router DRC report"
listed=$(grep -c '^violation type' "$reports/5_route_drc.rpt" 2>/dev/null)
[ "${listed:-1}" = 0 ] || fail "router DRC report lists ${listed:-unknown} violations"

# The router stage itself stops with "Design has unrouted nets" when a net
# is left open, so a finished route log without that line means none is.
if ! grep -q '^Elapsed time:' "$route_log" 2>/dev/null; then
  unrouted=unknown
  fail "router did not finish, see $route_log"
elif grep -q 'unrouted nets' "$route_log"; then
  unrouted=some
  fail "router left nets unrouted"
else
  unrouted=0
fi
final_metrics=$logs/6_report.json
nets=$(metric "$logs/5_2_route.json" detailedroute__route__net)
[ -n "$nets" ] || fail "no routed net count in $logs/5_2_route.json"

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

cells=$(metric "$final_metrics" finish__design__instance__count__stdcell)
macros=$(metric "$final_metrics" finish__design__instance__count__macros)
core=$(metric "$final_metrics" finish__design__core__area)
util=$(metric "$final_metrics" finish__design__instance__utilization)
seconds=$(cat "$logs"/*.log 2>/dev/null | sed -n 's/^Elapsed time: \([0-9:.]*\).*/\1/p' \
  | awk -F: '{ s = 0; for (i = 1; i <= NF; i++) s = s * 60 + $i; total += s } END { printf "%d", total }')
peak=$(cat "$logs"/*.log 2>/dev/null | sed -n 's/.*Peak memory: \([0-9]*\)KB.*/\1/p' | sort -n | tail -1)

printf 'pnr %s: %s standard cells, %s macros, core %s um2 at %s utilization\n' \
  "$name" "${cells:-?}" "${macros:-?}" "${core:-?}" "${util:-?}"
printf 'pnr %s: worst setup slack %s ps (%s), worst hold slack %s ps (%s)\n' \
  "$name" "${setup:-?}" "${setup_corner:-?}" "${hold:-?}" "${hold_corner:-?}"
printf 'pnr %s: %s nets, %s unrouted, %s DRC violations, %d min, peak %d MB\n' \
  "$name" "${nets:-?}" "${unrouted:-?}" "${drc:-?}" $(( ${seconds:-0} / 60 )) $(( ${peak:-0} / 1024 ))

if [ $failed = 0 ]; then
  echo "pnr $name: pass"
else
  echo "pnr $name: FAIL"
fi
exit $failed
