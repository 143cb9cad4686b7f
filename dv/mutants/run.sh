#!/bin/bash
# Runs every row of the mutant table (or the rows of the given units) on its own copy of the sources
#
# usage: dv/mutants/run.sh [UNIT...]
# MUTANT_TABLE (default dv/mutants/table.tsv), MUTANT_DIR (default build/mutants),
# MUTANT_TIMEOUT (seconds per simulation, default 600) and MUTANT_JOBS (rows at once, default 4).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$(realpath -m "${MUTANT_TABLE:-$root/dv/mutants/table.tsv}")
work=$(realpath -m "${MUTANT_DIR:-$root/build/mutants}")
limit=${MUTANT_TIMEOUT:-600}
jobs=${MUTANT_JOBS:-4}
units=" $* "

[ -f "$table" ] || { echo "run.sh: no mutant table $table"; exit 2; }

# Copy of the sources, with the row's line replaced when one is given
prepare() {
  local dir=$1 file=$2 line=$3 old=$4 new=$5
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$dir/"
  [ -d "$root/include" ] && cp -r "$root/include" "$dir/"
  [ -n "$file" ] || return 0
  [ -f "$dir/$file" ] || { echo "stale: $file is gone"; return 1; }
  local found
  found=$(OLD="$old" awk -v n="$line" '
    { text = $0; gsub(/^[ ]+|[ ]+$/, "", text) }
    text == ENVIRON["OLD"] { count++; where = NR; if (NR == n) exact = 1 }
    END { if (exact) print n; else if (count == 1) print where }' "$dir/$file")
  [ -n "$found" ] || { echo "stale: old text not in $file"; return 1; }
  NEW="$new" awk -v n="$found" '
    NR == n { match($0, /^[ ]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
    { print }' "$dir/$file" > "$dir/$file.new" && mv "$dir/$file.new" "$dir/$file"
  [ "$found" = "$line" ] || echo "moved to line $found"
  return 0
}

# Build and run one make-unit run; prints pass, fail, "does not build" or timeout
run_test() {
  local dir=$1 test=$2
  local unit=${test%.*} number=${test##*.}
  local unit_dir=dv/unit/$unit
  if [ -f "$dir/$unit_dir/runs" ]; then
    [ "$(grep -vc '^#' "$dir/$unit_dir/runs")" -ge "$number" ] || { echo "no run $test"; return; }
  elif [ "$number" != 1 ]; then
    echo "no run $test"
    return
  fi
  # The copy's own Makefile builds and runs it, so every path resolves inside the copy and the run
  # starts from the same random state as in make test. One job a row, because the rows themselves
  # run in parallel.
  make -C "$dir" --no-print-directory "run-$test" BUILD=build JOBS=1 RUN_TIMEOUT="$limit" \
    > "$dir/build.log" 2>&1
  local obj=$dir/build/unit/$unit result
  if [ ! -x "$obj/sim" ]; then
    result="does not build"
  elif [ -e "$dir/build/results/$test.pass" ]; then
    result=pass
  elif grep -q "^timeout: sending signal" "$obj/run$number.log" 2>/dev/null; then
    result=timeout
  else
    result=fail
  fi
  rm -rf "${dir:?}/build"
  echo "$result"
}

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$work/$id note status result
  note=$(prepare "$dir" "$file" "$line" "$old" "$new") || {
    echo "undecided ($note)" > "$work/$id.result"
    return
  }
  status=$(run_test "$dir" "$test")
  case $status in
    fail) result=killed ;;
    pass) result=survived ;;
    *) result="undecided ($status)" ;;
  esac
  [ -n "$note" ] && result="$result, $note"
  echo "$result" > "$work/$id.result"
}

mkdir -p "$work"
ids=()
declare -A row_test row_unit row_kind row_file row_line row_old row_new
while IFS=$'\t' read -r id unit file line old new kind test; do
  [ "$id" = id ] && continue
  [ -n "$id" ] || continue
  [ "$units" = "  " ] || [[ "$units" == *" $unit "* ]] || continue
  ids+=("$id")
  row_unit[$id]=$unit
  row_file[$id]=$file
  row_line[$id]=$line
  row_old[$id]=$old
  row_new[$id]=$new
  row_kind[$id]=$kind
  row_test[$id]=$test
done < "$table"

# Unmutated runs first, so a test that fails on its own kills nothing
run_baseline() {
  local test=$1
  prepare "$work/base-$test" "" "" "" "" > /dev/null
  run_test "$work/base-$test" "$test" > "$work/base-$test.result"
}

tests=$(printf '%s\n' "${row_test[@]}" | sort -u)
for test in $tests; do
  rm -f "$work/base-$test.result"
  run_baseline "$test" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait

declare -A baseline
for test in $tests; do
  baseline[$test]=$(cat "$work/base-$test.result" 2>/dev/null || echo "no result")
  echo "baseline $test: ${baseline[$test]}"
done

for id in "${ids[@]}"; do
  rm -f "$work/$id.result"
  if [ "${baseline[${row_test[$id]}]}" != pass ]; then
    echo "undecided (test fails without the fault)" > "$work/$id.result"
    continue
  fi
  run_row "$id" "${row_file[$id]}" "${row_line[$id]}" "${row_old[$id]}" "${row_new[$id]}" \
    "${row_test[$id]}" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait

# Survivors waived with a reason, at most two
declare -A waiver
waivers=$root/dv/mutants/waivers.tsv
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    [ "$id" = id ] || [ -z "$id" ] || waiver[$id]=$reason
  done < "$waivers"
fi
[ ${#waiver[@]} -le 2 ] || { echo "run.sh: more than two waivers"; exit 2; }

killed=0
survived=0
waived=0
undecided=0
printf '%-6s %-8s %-8s %-10s %s\n' id unit kind test result
for id in "${ids[@]}"; do
  result=$(cat "$work/$id.result" 2>/dev/null || echo "undecided (no result)")
  case $result in
    killed*) killed=$((killed + 1)) ;;
    survived*)
      if [ -n "${waiver[$id]:-}" ]; then
        waived=$((waived + 1))
        result="$result (waived: ${waiver[$id]})"
      else
        survived=$((survived + 1))
      fi
      ;;
    *) undecided=$((undecided + 1)) ;;
  esac
  printf '%-6s %-8s %-8s %-10s %s\n' "$id" "${row_unit[$id]}" "${row_kind[$id]}" "${row_test[$id]}" "$result"
done
echo "mutants: ${#ids[@]} rows, $killed killed, $waived waived, $survived survived, $undecided undecided"
[ $survived -eq 0 ] && [ $undecided -eq 0 ]
