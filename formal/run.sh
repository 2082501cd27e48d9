#!/usr/bin/env bash
# =============================================================================
# run.sh : run every proof in formal/, one line each
# =============================================================================

set -euo pipefail
cd "$(dirname "$0")"

out=../build/formal
jobs=${FORMAL_JOBS:-$(nproc)}

if ! command -v sby >/dev/null; then
  echo "formal: sby is not on PATH"
  exit 1
fi

proofs=$(find . -maxdepth 1 -name '*.sby' -printf '%f\n' | sed 's/\.sby$//' | sort)
if [[ -z $proofs ]]; then
  echo "formal: no .sby file in formal/"
  exit 1
fi

# Value of a key in one section of a .sby file
option() {
  awk -v section="[$2]" -v key="$3" '
    /^\[/ { inside = ($1 == section); next }
    inside && NF && $1 !~ /^#/ && (key == "" || $1 == key) { print (key == "" ? $0 : $2); exit }
  ' "$1.sby"
}

# =============================================================================
# Runs
# =============================================================================
mkdir -p "$out"

prove() {
  local name=$1 start=$SECONDS
  rm -rf "$out/$name" "$out/$name.seconds"
  sby -f -d "$out/$name" "$name.sby" >"$out/$name.log" 2>&1 || true
  echo $((SECONDS - start)) >"$out/$name.seconds"
}
export -f prove
export out

printf '%s\n' $proofs | xargs -P "$jobs" -I{} bash -c 'prove {}'

# =============================================================================
# Report
# =============================================================================
# A proof passes only on PASS in its status file. A proof without a timeout
# fails, because CI must not wait on it.
status=0
printf '%-16s %-6s %-14s %-10s %-8s %s\n' proof mode engine depth result seconds
for name in $proofs; do
  mode=$(option "$name" options mode)
  engine=$(option "$name" engines "")
  depth=$(option "$name" options depth)
  if [[ $mode == prove ]]; then
    depth=unbounded
  fi
  result=$(awk '{ print $1; exit }' "$out/$name/status" 2>/dev/null || true)
  result=${result:-MISSING}
  if [[ -z $(option "$name" options timeout) ]]; then
    result="$result,NO-TIMEOUT"
  fi
  printf '%-16s %-6s %-14s %-10s %-8s %s\n' "$name" "${mode:-?}" "${engine:-?}" "${depth:-20}" \
    "$result" "$(cat "$out/$name.seconds" 2>/dev/null || echo ?)"
  if [[ $result != PASS ]]; then
    echo "  log in build/formal/$name.log"
    status=1
  fi
done
exit "$status"
