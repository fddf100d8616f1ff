#!/usr/bin/env bash
# Apply each row of dv/mutants/mutants.tsv to a copy of the tree and run its test
# usage: scripts/mutants.sh   (MUTANT_TABLE=<file> runs the rows of another table)
set -uo pipefail

table="${MUTANT_TABLE:-dv/mutants/mutants.tsv}"
out=build/mutants

if [ ! -f "$table" ]; then
  echo "no mutant table"
  exit 1
fi

# One row in its own copy of the tree. A unit test builds with two jobs
# because the rows themselves run in parallel, while a top-level test gets
# four, because its build takes far longer than any unit's.
run_row() {
  local id="$1" unit file line old new test copy result build_jobs
  IFS=$'\t' read -r _ unit file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  copy="$out/$id"

  # a test that fails on the clean tree would count every fault as killed
  if sed -e 's/#.*//' dv/known_failures.list 2> /dev/null | awk '{print $1}' | grep -qx "$test"; then
    echo "NOTRUN   $id $file:$line $test is a known failure" > "$out/$id.result"
    return
  fi

  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    echo "STALE    $id $file:$line no longer holds the drawn text" > "$out/$id.result"
    return
  fi
  NEW_TEXT="$new" LINE="$line" awk 'NR == ENVIRON["LINE"] {print ENVIRON["NEW_TEXT"]; next} {print}' \
    "$copy/$file" > "$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"

  build_jobs=2
  if awk -v t="$test" '$1 == t && $4 == "tb_top" {found = 1} END {exit !found}' dv/tests.list; then
    build_jobs=4
  fi

  # a mutant often leaves a signal unused, which is no reason to skip it
  (cd "$copy" && JOBS=1 BUILD_JOBS=$build_jobs TEST_OUT=build/test EXTRA_VERILATOR_FLAGS=-Wno-fatal \
    scripts/run_tests.sh "$test" > mutant.log 2>&1)
  result=$(cat "$copy/build/test/$test/result" 2> /dev/null || echo NORESULT)
  case "$result" in
    FAIL) echo "KILLED   $id $file:$line by $test" ;;
    PASS) echo "SURVIVED $id $file:$line $test" ;;
    *)
      echo "NOTRUN   $id $file:$line $test ($result)"
      grep -A8 '^build of ' "$copy/mutant.log" | sed 's/^/         /'
      ;;
  esac > "$out/$id.result"

  # the log stays, the copy goes
  mv "$copy/mutant.log" "$out/$id.log"
  rm -rf "$copy"
}
export -f run_row
export table out

mkdir -p "$out"
ids=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $1 }' "$table")
# Four rows at once, each building with two jobs, keep the compilers of the
# larger units within the memory of an eight-core machine.
echo -n "$ids" | xargs -r -P "${JOBS:-4}" -n 1 bash -c 'run_row "$1"' _

# At most two survivors may be waived, each with its reason in the waiver list
waivers=dv/mutants/waivers.tsv
waived_ids=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ && $2 != "" {print $1}' "$waivers" 2> /dev/null)
if [ "$(echo "$waived_ids" | grep -c .)" -gt 2 ]; then
  echo "more than two waivers in $waivers"
  exit 1
fi

killed=0
survived=0
waived=0
broken=0
for id in $ids; do
  cat "$out/$id.result"
  case "$(head -1 "$out/$id.result" | cut -d' ' -f1)" in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED)
      if echo "$waived_ids" | grep -qx "$id"; then
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) broken=$((broken + 1)) ;;
  esac
done

if [ "$broken" -gt 0 ]; then
  echo "$killed killed, $survived survived, $waived waived, $broken not run"
else
  echo "$killed killed, $survived survived, $waived waived"
fi
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
