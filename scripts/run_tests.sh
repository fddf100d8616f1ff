#!/usr/bin/env bash
# Build and run the tests in dv/tests.list with Verilator; optional argument picks one test
set -uo pipefail

only="${1:-}"
# Each build takes half the cores, and at most four builds run at once, so
# the compilers of the coverage build of the whole top neither starve nor
# run the machine out of memory.
jobs="${JOBS:-$(nproc)}"
build_jobs="${BUILD_JOBS:-$((($(nproc) + 1) / 2))}"
parallel_builds="${PARALLEL_BUILDS:-4}"
limit="${TEST_TIMEOUT:-900}"
build_limit="${BUILD_TIMEOUT:-3600}"
list="${TEST_LIST:-dv/tests.list}"
known_list=dv/known_failures.list
out="${TEST_OUT:-build/test}"

mkdir -p "$out"

# A test line is "name folder seed" with its own top module tb_<name> in the
# folder, or "name folder seed top" when several tests share the build of
# <folder>/<top>.sv and the test is picked at run time with +test=<name>.
build_dir() {
  local name="$1" folder="$2" top="$3"
  if [ "$top" = "-" ]; then
    echo "$out/$name/obj"
  else
    echo "$out/shared_$(echo "$folder" | tr '/' '_')_$top"
  fi
}

build_one() {
  local folder="$1" top="$2" dir="$3"
  mkdir -p "$dir"
  rm -f "$dir/built"
  if [ ! -f "$folder/$top.sv" ] || [ ! -f "$folder/test.f" ]; then
    echo "missing $folder/$top.sv or $folder/test.f" > "$dir/build.log"
    return
  fi
  local status
  # shellcheck disable=SC2086
  timeout "$build_limit" verilator --binary --timing --assert -Wall -j "$build_jobs" \
      ${EXTRA_VERILATOR_FLAGS:-} --top-module "$top" rtl/lint.vlt dv/verilator_tb.vlt \
      -f "$folder/test.f" -Mdir "$dir" -o sim > "$dir/build.log" 2>&1
  status=$?
  if [ "$status" -eq 0 ]; then
    # only the binary is kept, because a full run of every build fills a small disk
    find "$dir" -maxdepth 1 -type f ! -name sim ! -name build.log -delete
    touch "$dir/built"
  else
    # the reason goes to the output, because CI keeps no build folder
    echo "build of $folder/$top failed (exit $status$([ "$status" -eq 124 ] && echo ", timed out"))"
    grep -E '%Error|error:|Killed|fatal' "$dir/build.log" | head -5
    tail -3 "$dir/build.log"
  fi
}

run_one() {
  local name="$1" folder="$2" seed="$3" top="$4" dir="$5"
  local status
  mkdir -p "$out/$name"
  rm -f "$out/$name/result"
  if [ ! -f "$dir/built" ]; then
    echo "BUILD" > "$out/$name/result"
    return
  fi
  local select=""
  if [ "$top" != "-" ]; then
    select="+test=$name"
  fi
  rm -f "$out/$name/coverage.dat"
  timeout "$limit" "$dir/sim" +verilator+rand+reset+2 "+verilator+seed+$seed" $select \
    "+verilator+coverage+file+$out/$name/coverage.dat" > "$out/$name/run.log" 2>&1
  status=$?
  if [ "$status" -eq 124 ]; then
    echo "TIMEOUT" > "$out/$name/result"
  elif [ "$status" -eq 0 ] && grep -q '^TEST PASSED$' "$out/$name/run.log" \
      && ! grep -qE '%Error|Assertion failed' "$out/$name/run.log"; then
    echo "PASS" > "$out/$name/result"
  else
    echo "FAIL" > "$out/$name/result"
  fi
}
export -f build_one run_one
export out limit build_limit build_jobs

# name folder seed [top], blank lines and # comments skipped
selected=$(sed -e 's/#.*//' "$list" \
  | awk -v only="$only" '(NF == 3 || NF == 4) && (only == "" || $1 == only) {
      top = (NF == 4) ? $4 : "-"; print $1, $2, $3, top }')
if [ -z "$selected" ]; then
  echo "no test selected${only:+ for $only}"
  echo "0 passed, 0 failed"
  exit 1
fi

# Builds first, one per test or per shared top, then the runs. The builds
# and runs of the whole top go first because they take longest.
plan=""
while read -r name folder seed top; do
  dir=$(build_dir "$name" "$folder" "$top")
  btop="$top"
  if [ "$top" = "-" ]; then
    btop="tb_$name"
  fi
  rank=1
  case "$folder" in dv/top*) rank=0 ;; esac
  plan+="$rank $name $folder $seed $top $dir $btop"$'\n'
done <<< "$selected"

echo -n "$plan" | awk 'NF == 7 {print $1, $3, $7, $6}' | sort -u | sort -s -n -k1,1 | cut -d' ' -f2- \
  | xargs -P "$parallel_builds" -L 1 bash -c 'build_one "$@"' _
echo -n "$plan" | sort -s -n -k1,1 | awk 'NF == 7 {print $2, $3, $4, $5, $6}' \
  | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

known=""
if [ -f "$known_list" ]; then
  known=$(sed -e 's/#.*//' "$known_list" | awk 'NF >= 1 {print $1}')
fi

passed=0
failed=0
while read -r name folder seed top; do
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
