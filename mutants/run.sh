#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================

set -euo pipefail
cd "$(dirname "$0")/.."

TABLE=mutants/mutants.tsv
ENABLED=mutants/enabled.txt
WORK=build/mutants
JOBS=${JOBS:-8}
TIME_LIMIT=${MUTANT_TIME_LIMIT:-900}

# =============================================================================
# One mutant
# =============================================================================

run_one() {
  local id=$1
  local row unit file line old new class test
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  if [[ -z "$row" ]]; then
    echo "mutants: no row $id in $TABLE" >&2
    return 1
  fi
  IFS=$'\t' read -r _ unit file line old new class test <<<"$row"

  local dir=$WORK/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  local start=$SECONDS
  local result

  # A line that has moved is followed while its text is unique in the file
  local found
  found=$(MUTANT_TEXT="$old" awk -v n="$line" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["MUTANT_TEXT"] { hits++; last = NR; if (NR == n) here = NR }
    END { if (here) print here; else if (hits == 1) print last }' "$file")

  if [[ -z "$found" ]]; then
    result=line-gone
  else
    local indent
    indent=$(sed -n "${found}p" "$file" | sed -E 's/^([ ]*).*/\1/')
    # The new text goes through the environment, so awk leaves backslashes alone
    MUTANT_TEXT="$indent$new" awk -v n="$found" 'NR == n { print ENVIRON["MUTANT_TEXT"]; next } 1' \
      "$file" >"$dir/$file"

    if ! verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module csw_top \
         -F "$dir/rtl/csw.f" >"$dir/build.log" 2>&1; then
      result=build-error
    elif [[ "$test" == equiv\ * ]]; then
      # A row proved equivalent runs a k-induction miter of the product
      # module against the mutant copy instead of a test
      local miter=${test#equiv }
      local module
      module=$(basename "$miter" .sv)
      module=${module%_miter}
      mkdir -p "$dir/equiv"
      cp "$file" "$dir/equiv/product.sv"
      sed -E "s/^module ${module}\b/module ${module}_mutant/" "$dir/$file" >"$dir/equiv/mutant.sv"
      cp "$miter" "$dir/equiv/miter.sv"
      cat >"$dir/equiv/equiv.sby" <<EOT
[options]
mode prove
depth 24

[engines]
smtbmc

[script]
read -formal -DSYNTHESIS product.sv mutant.sv miter.sv
prep -top ${module}_miter

[files]
product.sv
mutant.sv
miter.sv
EOT
      if (cd "$dir/equiv" && timeout "$TIME_LIMIT" sby -f equiv.sby >sby.log 2>&1); then
        result=equivalent
      else
        result=not-proved
      fi
    else
      # Table entries such as TESTS=name go to the environment, the rest to
      # pytest. The entry is split without globbing, because node ids such as
      # test_store[mid] hold brackets.
      local -a settings=()
      local -a arguments=()
      local -a tokens=()
      local token
      read -ra tokens <<<"$test"
      for token in "${tokens[@]}"; do
        if [[ "$token" == *=* ]]; then
          settings+=("$token")
        else
          arguments+=("$token")
        fi
      done

      local status=0
      env "${settings[@]}" \
        CSW_RTL_DIR="$PWD/$dir/rtl" \
        CSW_UNIT_BUILD_DIR="$PWD/$dir/build" \
        PYTHONDONTWRITEBYTECODE=1 \
        timeout -k 30 "$TIME_LIMIT" python3 -m pytest -q -x -p no:cacheprovider \
          -o empty_parameter_set_mark=fail_at_collect "${arguments[@]}" \
        >"$dir/test.log" 2>&1 </dev/null || status=$?

      case $status in
        0)   result=survived ;;
        1)   if grep -q '%Error: Exiting due to' "$dir/test.log"; then
               result=build-error
             else
               result=killed
             fi ;;
        124) result=time-out ;;
        *)   result=error ;;
      esac
    fi
  fi

  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$result" "$((SECONDS - start))" >"$dir/result"
  printf '%-4s %-12s %-8s %-12s %4ss\n' "$id" "$unit" "$class" "$result" "$((SECONDS - start))"
}

if [[ "${1:-}" == "--one" ]]; then
  run_one "$2"
  exit
fi

# =============================================================================
# Selection
# =============================================================================

if [[ ! -f "$TABLE" ]]; then
  echo "mutants: $TABLE is missing, draw it with mutants/draw.py" >&2
  exit 1
fi

if [[ $# -gt 0 ]]; then
  ids=("$@")
else
  units=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$ENABLED" 2>/dev/null || true)
  mapfile -t ids < <(awk -F'\t' -v units="$units" '
    BEGIN { n = split(units, list, /[[:space:]]+/); for (i = 1; i <= n; i++) on[list[i]] = 1 }
    !/^#/ && $1 != "id" && ($2 in on) { print $1 }' "$TABLE")
fi

total=$(awk -F'\t' '!/^#/ && $1 != "id" && NF' "$TABLE" | wc -l)
if [[ $total -eq 0 ]]; then
  echo "mutants: $TABLE holds no rows" >&2
  exit 1
fi

if [[ ${#ids[@]} -eq 0 ]]; then
  echo "mutants: no unit enabled, 0 of $total rows run"
  exit 0
fi

# =============================================================================
# Parallel runs
# =============================================================================

mkdir -p "$WORK"
printf '%s\n' "${ids[@]}" | xargs -P "$JOBS" -n 1 bash mutants/run.sh --one || true

results=$WORK/results.tsv
for id in "${ids[@]}"; do
  cat "$WORK/$id/result" 2>/dev/null || printf '%s\t-\t-\tnot-run\t0\n' "$id"
done >"$results"

# At most two rows may be waived, each proved equivalent or listed with its
# reason in waived.tsv; a listed row that is killed needs no waiver
WAIVED=mutants/waived.tsv
killed=$(awk -F'\t' '$4 == "killed"' "$results" | wc -l)
equivalent=$(awk -F'\t' '$4 == "equivalent"' "$results" | wc -l)
waived=$(awk -F'\t' 'FNR == NR { if (!/^#/ && NF >= 2) on[$1] = 1; next }
                      $4 == "survived" && ($1 in on)' "$WAIVED" "$results" | wc -l)
echo "mutants: $killed of ${#ids[@]} killed, $equivalent proved equivalent, $waived waived," \
     "$total rows in the table, results in $results"
awk -F'\t' '$4 != "killed" { print "mutants: " $1 " " $4 }' "$results"
[[ $((equivalent + waived)) -le 2 && $((killed + equivalent + waived)) -eq ${#ids[@]} ]]
