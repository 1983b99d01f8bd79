#!/usr/bin/env bash
# ============================================================================
# mutants_run.sh : run enabled mutants on copies of the RTL tree
# ============================================================================
# Usage: scripts/mutants_run.sh [id ...]      every enabled row, or the rows named
#        scripts/mutants_run.sh --list [id ...]
#        scripts/mutants_run.sh --one id
#        scripts/mutants_run.sh --report id ...
# make mutants runs each row as one job of its pool (--one) and then reports.

set -uo pipefail

table=mutants/mutants.tsv
enabled=mutants/enabled.txt
root=${MUTANT_DIR:-build/mutants}

for file in "$table" "$enabled"; do
  [[ -f $file ]] || { echo "FAIL mutants: $file is missing"; exit 1; }
done

rows() {
  grep -vE '^(#|id\b|$)' "$table"
}

# ---- Selection ----------------------------------------------------------------
# Prints id:unit:target of every row of an enabled unit, or of the rows named.
list_rows() {
  local id unit file line old new target rest
  while IFS=$'\t' read -r id unit file line old new target rest; do
    if (($# > 0)); then
      [[ " $* " == *" $id "* ]] || continue
    else
      grep -qx "$unit" <(sed 's/#.*//;s/[[:space:]]//g' "$enabled") || continue
    fi
    echo "$id:$unit:$target"
  done < <(rows)
}

# ---- One mutant ---------------------------------------------------------------
# Writes killed, survived, build-error, line-gone or error to <dir>/status.
# The tests of the row's target run model by model, each model's tests in one
# make that joins the job pool and starts no test after the first one that
# fails. A failure listed as a known failure is not a kill, as in make test.
# Models left unbuilt once the mutant is killed still pass Verilator's front
# end, so that a mutant that does not build is reported as such.
mutate() {
  local id=$1 file=$2 line=$3 old=$4 new=$5
  local dir=$root/$id
  local copy=$dir/$file
  local found

  # The line may have moved since the draw. Its text is then looked up again,
  # and the copy nearest the old line number is taken.
  found=$(OLD="$old" LINE=$line awk '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = NR - ENVIRON["LINE"]; if (distance < 0) distance = -distance
      if (best == "" || distance < best) { best = distance; nearest = NR } }
    END { print nearest }' "$copy" 2>/dev/null)
  if [[ -z $found ]]; then
    echo line-gone
    return
  fi
  if [[ $found != "$line" ]]; then
    echo "moved from line $line to $found" > "$dir/note"
  fi

  NEW="$new" LINE=$found awk 'NR == ENVIRON["LINE"] {
      match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
    { print }' "$copy" > "$copy.mutant" && mv "$copy.mutant" "$copy"
  if cmp -s "$copy" "rtl/${file#rtl/}"; then
    echo error
    return
  fi
  echo mutated
}

judge() {
  local dir=$1 target=$2
  local -a plan tests results
  local group model later summary passed=0 failed

  mapfile -t plan < <(make --no-print-directory -s "mutant-plan-${target#test-}" 2> /dev/null)
  if ((${#plan[@]} == 0)); then
    echo "no test in $target" > "$dir/note"
    echo error
    return
  fi

  for ((group = 0; group < ${#plan[@]}; group++)); do
    read -r model tests_line <<< "${plan[group]}"
    read -r -a tests <<< "$tests_line"
    results=("${tests[@]/#/$dir/build/tests/}")
    results=("${results[@]/%/.result}")

    make --no-print-directory -S RTL_DIR="$dir/rtl" BUILD_DIR="$dir/build" STOP_ON_FAIL=1 \
      "${results[@]}" >> "$dir/test.log" 2>&1
    if grep -q '^ERROR model' "$dir/test.log"; then
      echo build-error
      return
    fi

    # Only the tests that ran are counted, so that none is reported as lost.
    local -a ran=()
    local test
    for test in "${tests[@]}"; do
      [[ -f $dir/build/tests/$test.result ]] && ran+=("$test")
    done
    if ((${#ran[@]} > 0)); then
      scripts/test_summary.py --verbose --results "$dir/build/tests" \
        $(for list in dv/*/expected_failures.txt; do echo --list "$list"; done) "${ran[@]}" \
        > "$dir/summary.txt"
    fi
    summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$dir/summary.txt" 2> /dev/null | tail -1)
    if [[ -z $summary ]]; then
      echo error
      return
    fi
    failed=$(sed -E 's/^[0-9]+ passed, ([0-9]+) failed.*/\1/' <<< "$summary")
    passed=$((passed + ${summary%% *}))

    if ((failed > 0)); then
      grep -E '^(FAIL|ERROR) ' "$dir/summary.txt" | head -1 | awk '{ print $2 }' > "$dir/killer"
      for ((later = group + 1; later < ${#plan[@]}; later++)); do
        read -r model _ <<< "${plan[later]}"
        if ! make --no-print-directory -s RTL_DIR="$dir/rtl" BUILD_DIR="$dir/build" \
          "model-lint-$model" >> "$dir/lint.log" 2>&1; then
          echo "ERROR model $model did not pass the Verilator front end" >> "$dir/test.log"
          echo build-error
          return
        fi
      done
      echo killed
      return
    fi
    if ((${#ran[@]} < ${#tests[@]})); then
      echo error
      return
    fi
  done

  if ((passed > 0)); then
    echo survived
  else
    echo error
  fi
}

run_one() {
  local id=$1
  local row unit file line old new target kind waiver status
  local dir=$root/$id
  local start=$SECONDS

  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  rm -rf "$dir"
  mkdir -p "$dir"
  if [[ -z $row ]]; then
    echo error > "$dir/status"
    return
  fi
  IFS=$'\t' read -r _ unit file line old new target kind waiver <<< "$row"
  cp -r rtl "$dir/rtl"

  status=$(mutate "$id" "$file" "$line" "$old" "$new")
  if [[ $status == mutated ]]; then
    status=$(judge "$dir" "$target")
  fi

  # A survivor marked equivalent in the table must also be proved so.
  if [[ $status == survived && $waiver == equivalent* ]]; then
    scripts/mutants_equiv.sh "$dir" "$file" > "$dir/equiv.log" 2>&1
  fi

  # Wall seconds, then the user and system seconds of the processes it waited for
  times > "$dir/time"
  echo "$((SECONDS - start))$(tail -1 "$dir/time" | awk '{
    for (i = 1; i <= 2; i++) { split($i, part, "m"); printf " %.1f", part[1] * 60 + part[2] } }')" \
    > "$dir/time"
  echo "$status" > "$dir/status"
}

# ---- Report -------------------------------------------------------------------
report() {
  local killed=0 equivalent=0 waived=0 failed=0
  local id unit file line old new target kind waiver status note killer

  if (($# == 0)); then
    echo "NOTE mutants: no enabled rows in $table"
    return 0
  fi

  while IFS=$'\t' read -r id unit file line old new target kind waiver; do
    [[ " $* " == *" $id "* ]] || continue
    status=$(cat "$root/$id/status" 2>/dev/null || echo error)
    note=""
    [[ -f $root/$id/note ]] && note=" ($(cat "$root/$id/note"))"
    case $status in
      killed)
        killed=$((killed + 1))
        killer=$(cat "$root/$id/killer" 2> /dev/null)
        echo "PASS $id killed by $target${killer:+ ($killer)}, $file:$line$note"
        ;;
      survived)
        if [[ $waiver == equivalent* ]]; then
          if grep -q '^PASS' "$root/$id/equiv.log" 2>/dev/null; then
            equivalent=$((equivalent + 1))
            echo "PASS $id survived $target, proved equivalent: ${waiver#equivalent: }"
          else
            failed=$((failed + 1))
            echo "FAIL $id survived $target, equivalence not proved, see $root/$id/equiv.log"
          fi
        elif [[ -n $waiver ]]; then
          waived=$((waived + 1))
          echo "PASS $id survived $target, waived: $waiver"
        else
          failed=$((failed + 1))
          echo "FAIL $id survived $target, $file:$line: $new"
        fi
        ;;
      *)
        failed=$((failed + 1))
        echo "FAIL $id $status, $file:$line$note, see $root/$id"
        ;;
    esac
  done < <(rows)

  echo "$((killed + equivalent + waived)) passed ($killed killed, $equivalent proved equivalent, $waived waived), $failed failed"
  ((failed == 0))
}

case ${1:-} in
  --list)
    shift
    list_rows "$@"
    ;;
  --one)
    run_one "$2"
    ;;
  --report)
    shift
    report "$@"
    ;;
  *)
    exec make --no-print-directory mutants ${*:+MUTANT_SELECT="$*"}
    ;;
esac
