#!/usr/bin/env bash
# ============================================================================
# mutants_run.sh : run enabled mutants on copies of the RTL tree
# ============================================================================
# Usage: scripts/mutants_run.sh [id ...]
# Without ids, every row of a unit listed in mutants/enabled.txt runs.

set -uo pipefail

table=mutants/mutants.tsv
enabled=mutants/enabled.txt
root=${MUTANT_DIR:-build/mutants}
jobs=${JOBS:-2}

for file in "$table" "$enabled"; do
  [[ -f $file ]] || { echo "FAIL mutants: $file is missing"; exit 1; }
done

# ---- One mutant ---------------------------------------------------------------
# Writes killed, survived, build-error, line-gone or error to <dir>/status.
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6 waiver=$7
  local dir=$root/$id
  local copy=$dir/$file
  local found

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  # The line may have moved since the draw. Its text is then looked up again,
  # and the copy nearest the old line number is taken.
  found=$(OLD="$old" LINE=$line awk '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = NR - ENVIRON["LINE"]; if (distance < 0) distance = -distance
      if (best == "" || distance < best) { best = distance; nearest = NR } }
    END { print nearest }' "$copy" 2>/dev/null)
  if [[ -z $found ]]; then
    echo line-gone > "$dir/status"
    return
  fi
  if [[ $found != "$line" ]]; then
    echo "moved from line $line to $found" > "$dir/note"
  fi

  NEW="$new" LINE=$found awk 'NR == ENVIRON["LINE"] {
      match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
    { print }' "$copy" > "$copy.mutant" && mv "$copy.mutant" "$copy"
  if cmp -s "$copy" "rtl/${file#rtl/}"; then
    echo error > "$dir/status"
    return
  fi

  make --no-print-directory RTL_DIR="$dir/rtl" BUILD_DIR="$dir/build" JOBS=1 \
    "$target" > "$dir/test.log" 2>&1
  local summary
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$dir/test.log" | tail -1)
  local failed
  failed=$(sed -E 's/^[0-9]+ passed, ([0-9]+) failed.*/\1/' <<< "$summary")
  if grep -q '^ERROR model' "$dir/test.log"; then
    echo build-error > "$dir/status"
  elif [[ -z $summary ]]; then
    echo error > "$dir/status"
  elif [[ $failed != 0 ]]; then
    echo killed > "$dir/status"
  elif [[ ${summary%% *} -gt 0 ]]; then
    echo survived > "$dir/status"
    # A survivor marked equivalent in the table must also be proved so.
    if [[ $waiver == equivalent* ]]; then
      scripts/mutants_equiv.sh "$dir" "$file" > "$dir/equiv.log" 2>&1
    fi
  else
    echo error > "$dir/status"
  fi
}

# ---- Select rows --------------------------------------------------------------
declare -a rows=()
while IFS=$'\t' read -r id unit file line old new target kind waiver; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  if (($# > 0)); then
    [[ " $* " == *" $id "* ]] || continue
  else
    grep -qx "$unit" <(sed 's/#.*//;s/[[:space:]]//g' "$enabled") || continue
  fi
  rows+=("$id")
  run_one "$id" "$file" "$line" "$old" "$new" "$target" "$waiver" < /dev/null &
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
done < "$table"
wait

if ((${#rows[@]} == 0)); then
  echo "NOTE mutants: no enabled rows in $table"
  exit 0
fi

# ---- Report -------------------------------------------------------------------
killed=0
equivalent=0
waived=0
failed=0
while IFS=$'\t' read -r id unit file line old new target kind waiver; do
  [[ " ${rows[*]} " == *" $id "* ]] || continue
  status=$(cat "$root/$id/status" 2>/dev/null || echo error)
  note=""
  [[ -f $root/$id/note ]] && note=" ($(cat "$root/$id/note"))"
  case $status in
    killed)
      killed=$((killed + 1))
      echo "PASS $id killed by $target, $file:$line$note"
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
      echo "FAIL $id $status, $file:$line, see $root/$id"
      ;;
  esac
done < "$table"

echo "$((killed + equivalent + waived)) passed ($killed killed, $equivalent proved equivalent, $waived waived), $failed failed"
((failed == 0))
