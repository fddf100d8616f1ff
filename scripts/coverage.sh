#!/usr/bin/env bash
# Line and branch coverage of the RTL over every test, and the test plan's cover points
set -uo pipefail

out="${TEST_OUT:-build/coverage}"
target=90
known_list=dv/known_failures.list
exclusions=dv/coverage_exclusions.tsv

# Test results are judged by make test, so a failing test only costs its
# coverage here. A test that left no coverage data fails the check below.
# The coverage counters keep Verilator from flattening rsf_rsm, which then
# reports its handshakes between submodules as circular (UNOPTFLAT). Yosys
# finds no combinational loop there (make elab), so the warning is off here.
EXTRA_VERILATOR_FLAGS="--coverage-line --coverage-user -Wno-UNOPTFLAT" TEST_OUT="$out" scripts/run_tests.sh \
  > "$out.log" 2>&1
grep -A8 '^build of ' "$out.log"
tail -1 "$out.log"

# A test that stops on an error writes no coverage data. That is only
# accepted for a test listed as a known failure.
status=0
data=()
known=$(sed -e 's/#.*//' "$known_list" | awk 'NF {print $1}')
while read -r name; do
  if [ -s "$out/$name/coverage.dat" ]; then
    data+=("$out/$name/coverage.dat")
  elif echo "$known" | grep -qx "$name"; then
    echo "no coverage data from $name, a known failure"
  else
    echo "no coverage data from $name"
    status=1
  fi
done < <(sed -e 's/#.*//' dv/tests.list | awk 'NF == 3 || NF == 4 {print $1}')
[ "${#data[@]}" -gt 0 ] || { echo "no coverage data at all"; exit 1; }

verilator_coverage --write "$out/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1

# RTL only, less the excluded files, each listed with its reason
removes=()
if [ -f "$exclusions" ]; then
  while IFS=$'\t' read -r pattern _; do
    removes+=("$pattern")
  done < <(grep -v '^#' "$exclusions" | awk -F'\t' 'NF >= 2')
fi
lcov -q --branch-coverage --ignore-errors inconsistent,unused --extract "$out/merged.info" 'rtl/*' \
  -o "$out/rtl.info" || exit 1
if [ "${#removes[@]}" -gt 0 ]; then
  lcov -q --branch-coverage --ignore-errors inconsistent,unused --remove "$out/rtl.info" "${removes[@]}" \
    -o "$out/rtl.info" || exit 1
fi
lcov --branch-coverage --ignore-errors inconsistent --summary "$out/rtl.info" > "$out/summary.txt" 2>&1 || exit 1
lcov --branch-coverage --ignore-errors inconsistent --list "$out/rtl.info" > "$out/files.txt" 2>&1 || true

lines=$(sed -nE 's/^ *lines\.*: ([0-9.]+)%.*/\1/p' "$out/summary.txt")
branches=$(sed -nE 's/^ *branches\.*: ([0-9.]+)%.*/\1/p' "$out/summary.txt")
if [ -z "$lines" ] || [ -z "$branches" ]; then
  cat "$out/summary.txt"
  echo "coverage summary not understood"
  exit 1
fi
grep -E '^ *(lines|branches)' "$out/summary.txt"

miss=0
for figure in "lines $lines" "branches $branches"; do
  set -- $figure
  if awk -v value="$2" -v goal="$target" 'BEGIN {exit !(value < goal)}'; then
    echo "coverage of $1 is $2%, below $target%"
    miss=1
  fi
done

# Cover points: every one the test plan names must be hit at least once
points=$(grep -oE '``cp_[a-z0-9_]+``' doc/testplan.rst | tr -d '`' | sort -u)
[ -n "$points" ] || { echo "the test plan names no cover points"; exit 1; }
hit=0
total=0
for point in $points; do
  total=$((total + 1))
  count=$(grep -F "$point'" "$out/merged.dat" | awk '{sum += $NF} END {print sum + 0}')
  if ! grep -qF "$point'" "$out/merged.dat"; then
    echo "cover point $point is not in the testbench"
    status=1
  elif [ "$count" -eq 0 ]; then
    echo "cover point $point never hit"
    miss=1
  else
    hit=$((hit + 1))
  fi
done
echo "cover points: $hit of $total hit"

if [ "$miss" -eq 1 ]; then
  if echo "$known" | grep -qx coverage; then
    echo "coverage target missed, listed in $known_list"
  else
    status=1
  fi
fi
exit $status
