#!/usr/bin/env bash
# Build and run the tests in dv/tests.list with Verilator; optional argument picks one test
set -uo pipefail

only="${1:-}"
jobs="${JOBS:-4}"
limit="${TEST_TIMEOUT:-900}"
list=dv/tests.list
known_list=dv/known_failures.list
out=build/test

mkdir -p "$out"

run_one() {
  local name="$1" folder="$2" seed="$3"
  local dir="$out/$name"
  local status
  mkdir -p "$dir"
  rm -f "$dir/result"
  if [ ! -f "$folder/tb_$name.sv" ] || [ ! -f "$folder/test.f" ]; then
    echo "MISSING" > "$dir/result"
    return
  fi
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wall -j 2 ${EXTRA_VERILATOR_FLAGS:-} \
      --top-module "tb_$name" rtl/lint.vlt dv/verilator_tb.vlt -f "$folder/test.f" \
      -Mdir "$dir/obj" -o sim > "$dir/build.log" 2>&1; then
    echo "BUILD" > "$dir/result"
    return
  fi
  timeout "$limit" "$dir/obj/sim" +verilator+rand+reset+2 "+verilator+seed+$seed" > "$dir/run.log" 2>&1
  status=$?
  if [ "$status" -eq 124 ]; then
    echo "TIMEOUT" > "$dir/result"
  elif [ "$status" -eq 0 ] && grep -q '^TEST PASSED$' "$dir/run.log" \
      && ! grep -qE '%Error|Assertion failed' "$dir/run.log"; then
    echo "PASS" > "$dir/result"
  else
    echo "FAIL" > "$dir/result"
  fi
}
export -f run_one
export out limit

# name folder seed, blank lines and # comments skipped
selected=$(sed -e 's/#.*//' "$list" | awk -v only="$only" 'NF == 3 && (only == "" || $1 == only)')
if [ -z "$selected" ]; then
  echo "no test selected${only:+ for $only}"
  echo "0 passed, 0 failed"
  exit 1
fi

echo "$selected" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

known=""
if [ -f "$known_list" ]; then
  known=$(sed -e 's/#.*//' "$known_list" | awk 'NF >= 1 {print $1}')
fi

passed=0
failed=0
while read -r name folder seed; do
  result=$(cat "$out/$name/result" 2>/dev/null || echo "NORESULT")
  is_known=0
  if echo "$known" | grep -qx "$name"; then
    is_known=1
  fi
  if [ "$result" = "PASS" ]; then
    passed=$((passed + 1))
    if [ "$is_known" -eq 1 ]; then
      echo "PASS   $name (listed as a known failure)"
    else
      echo "PASS   $name"
    fi
  elif [ "$is_known" -eq 1 ]; then
    echo "KNOWN  $name ($result, log in $out/$name)"
  else
    failed=$((failed + 1))
    echo "FAIL   $name ($result, log in $out/$name)"
  fi
done <<< "$selected"

echo "$passed passed, $failed failed"
if [ "$failed" -gt 0 ]; then
  exit 1
fi
exit 0
