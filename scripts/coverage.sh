#!/bin/bash
# Coverage check: merges the data that make test wrote for each test of
# dv/tests.list and checks it against the sign-off limits.
# With --config it prints the coverage flags of the test builds instead.
set -uo pipefail

if [[ "${1:-}" == --config ]]; then
  build=${2:-build}
  mkdir -p "$build/coverage"

  # Whole-file exclusions are also left out of the build, because the generated
  # tables alone would add some 300,000 points and many minutes to every compile.
  # Verilator files the points of an included function under the line that
  # includes it, so an excluded header is switched off at each `include.
  config=$({
    echo '`verilator_config'
    # testbench code is not measured, so it carries no line counters
    echo 'coverage_off -file "*dv/tb/*"'
    echo 'coverage_off -file "*dv/unit/*"'
    awk -F'|' '!/^#/ && $2 ~ /^ *\* *$/ {gsub(/ /, "", $1); print $1}' dv/coverage_exclusions.list \
      | while read -r file; do
        echo "coverage_off -file \"*$file\""
        if [[ "$file" == *.vh ]]; then
          grep -n "^ *\`include \"$(basename "$file")\"" rtl/*/*.v dv/unit/*/*.sv dv/tb/*.sv \
            | awk -F: '{print "coverage_off -file \"*" $1 "\" -lines " $2}'
        fi
      done
  })

  # the name follows the contents, so test models are rebuilt when it changes
  vlt="$build/coverage/off-$(echo "$config" | md5sum | cut -c1-8).vlt"
  [[ -f "$vlt" ]] || echo "$config" > "$vlt"
  echo "--coverage-line --coverage-user $vlt"
  exit 0
fi

build=${1:-build}
out="$build/coverage"
tests="$build/tests"
mkdir -p "$out"
start=$(date +%s)

source scripts/lib.sh
declare -A known
read_known || exit 1

# Every test of the list needs data from a passing run that is newer than the
# sources. A failing test listed in dv/known_failures.list is left out.
failed=0
dats=()
while IFS='|' read -r name _; do
  name=$(trim "$name")
  [[ -z "$name" || "$name" == \#* ]] && continue
  dat="$tests/$name.dat"
  log="$tests/$name.log"
  if ! run_passed "$tests/$name.rc" "$log"; then
    if [[ -n "${known[$name]:-}" ]]; then
      echo "KNOWN $name: not merged, ${known[$name]}"
    else
      echo "FAIL $name: no passing run in $tests, run make test first"
      failed=$((failed + 1))
    fi
  elif [[ ! -s "$dat" ]]; then
    echo "FAIL $name: no coverage data $dat"
    failed=$((failed + 1))
  elif [[ -n "$(find rtl dv/checkers dv/unit dv/tb -type f -newer "$dat" -print -quit)" ]]; then
    echo "FAIL $name: $dat is older than the sources, run make test first"
    failed=$((failed + 1))
  else
    dats+=("$dat")
  fi
done < dv/tests.list
[[ ${#dats[@]} -gt 0 ]] || { echo "FAIL: no coverage data in $tests"; exit 1; }

# merge, annotate and check
verilator_coverage --write "$out/merged.dat" "${dats[@]}" || exit 1
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/annotate.log" || exit 1
python3 scripts/coverage_summary.py "$out/merged.dat" dv/coverage_exclusions.list \
  dv/testplan.rst "$out/uncovered.txt"
summary=$?
echo "${#dats[@]} tests merged in $(($(date +%s) - start)) s, $failed missing"
[[ $failed -eq 0 && $summary -eq 0 ]]
