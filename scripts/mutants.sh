#!/usr/bin/env bash
# Apply each row of dv/mutants/mutants.tsv to a copy of the tree and run its test
# usage: scripts/mutants.sh [--ci]   (--ci keeps the units of dv/mutants/ci_units.list)
set -uo pipefail

table=dv/mutants/mutants.tsv
units_list=dv/mutants/ci_units.list
out=build/mutants

if [ ! -f "$table" ]; then
  echo "no mutant table"
  exit 1
fi

units=""
if [ "${1:-}" = "--ci" ]; then
  units=$(sed -e 's/#.*//' "$units_list" 2> /dev/null | awk 'NF {print $1}')
  if [ -z "$units" ]; then
    echo "no units listed in $units_list"
    echo "0 killed, 0 survived"
    exit 0
  fi
fi

killed=0
survived=0
broken=0
mkdir -p "$out"
while IFS=$'\t' read -r id unit file line old new test; do
  case "$id" in '#'* | id | '') continue ;; esac
  if [ -n "$units" ] && ! echo "$units" | grep -qx "$unit"; then
    continue
  fi

  # fresh copy of the tree without build products
  copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    echo "STALE    $id $file:$line no longer holds the drawn text"
    broken=$((broken + 1))
    continue
  fi
  NEW_TEXT="$new" LINE="$line" awk 'NR == ENVIRON["LINE"] {print ENVIRON["NEW_TEXT"]; next} {print}' \
    "$copy/$file" > "$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"

  # a mutant often leaves a signal unused, which is no reason to skip it
  (cd "$copy" && JOBS=1 EXTRA_VERILATOR_FLAGS=-Wno-fatal scripts/run_tests.sh "$test" > mutant.log 2>&1)
  result=$(cat "$copy/build/test/$test/result" 2> /dev/null || echo NORESULT)
  case "$result" in
    FAIL)
      echo "KILLED   $id $file:$line by $test"
      killed=$((killed + 1))
      ;;
    PASS)
      echo "SURVIVED $id $file:$line $test"
      survived=$((survived + 1))
      ;;
    *)
      echo "NOTRUN   $id $file:$line $test ($result)"
      broken=$((broken + 1))
      ;;
  esac
done < "$table"

if [ "$broken" -gt 0 ]; then
  echo "$killed killed, $survived survived, $broken not run"
else
  echo "$killed killed, $survived survived"
fi
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
