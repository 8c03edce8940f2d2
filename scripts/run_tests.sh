#!/bin/bash
# Build and run every test of dv/tests.list, or those whose name matches $2.
# A failing test named in dv/known_failures.list is reported as known and
# does not fail the run.
set -uo pipefail
build=${1:-build}
filter=${2:-.}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/tests" "$build/obj"

# every test writes line, branch and cover-point data for make coverage
coverage=$(bash scripts/coverage.sh --config "$build") || exit 1

source scripts/lib.sh
declare -A known
read_known || exit 1
[[ -f dv/tests.list ]] || { echo "FAIL: dv/tests.list is missing"; exit 1; }

# object folders are keyed by the sources' contents as well as the command
tree_key=$(cat rtl/*.f rtl/include/* rtl/*/*.v dv/checkers/*.sv dv/unit/*/*.sv dv/tb/*.sv dv/tb/*/* \
  2> /dev/null | md5sum | cut -c1-8)

# The top-level testbench runs every test from one initial block, which gcc takes
# some 20 minutes to compile once every task, function and wide operation is
# expanded into it. We keep functions out of line and wide operations as library
# calls on these models. scripts/mutants.py adds the same flags.
top_level_flags="-fno-inline-funcs-eager -fno-expand"

# fields: name | top module | parameters | sources | run arguments | extra Verilator flags
names=()
declare -A binary runargs_of objdir_of
builds="$build/tests/builds"
: > "$builds"
while IFS='|' read -r name top params sources runargs vflags; do
  name=$(trim "$name")
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ "$name" =~ $filter ]] || continue
  top=$(trim "$top")
  [[ "$top" == tb_sjp_top ]] && vflags="$vflags $top_level_flags"
  key=$(echo "$tree_key $top $params $sources $vflags $coverage" | md5sum | cut -c1-12)
  objdir="$build/obj/$top-$key"
  names+=("$name")
  binary[$name]="$objdir/V$top"
  objdir_of[$name]=$objdir
  runargs_of[$name]="$runargs"
  if [[ ! -x "$objdir/V$top" ]] && ! grep -q "$objdir" "$builds"; then
    echo "verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style" \
      "--x-assign unique --x-initial unique -j 2 --output-groups 0" \
      "-MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'" \
      "$coverage -F rtl/sjp.f $vflags $params $sources dv/checkers/*.sv" \
      "--top-module $top -Mdir $objdir > $objdir.build.log 2>&1" >> "$builds"
  fi
done < dv/tests.list
if [[ ${#names[@]} -eq 0 ]]; then
  echo "FAIL: no test of dv/tests.list matches '$filter'"
  echo "0 passed, 1 failed"
  exit 1
fi

# Builds run in parallel, two compiler jobs each. They start from the end of
# the list, because the top-level models come last and take longest.
echo "building $(wc -l < "$builds") models"
tac "$builds" | xargs -P "$(( (jobs + 1) / 2 ))" -d '\n' -I{} bash -c {}
declare -A build_failed
for name in "${names[@]}"; do
  [[ -x "${binary[$name]}" ]] || build_failed[$name]="${objdir_of[$name]}.build.log"
done

# runs in parallel, one process per test
commands="$build/tests/commands"
: > "$commands"
for name in "${names[@]}"; do
  [[ -n "${build_failed[$name]:-}" ]] && continue
  echo "rm -f $build/tests/$name.dat; timeout 1200 ${binary[$name]} +verilator+rand+reset+2" \
    "${runargs_of[$name]} +verilator+coverage+file+$build/tests/$name.dat" \
    "> $build/tests/$name.log 2>&1; echo \$? > $build/tests/$name.rc" >> "$commands"
done
# the longest runs, the private top-level tests, are last in the list
tac "$commands" | xargs -P "$jobs" -d '\n' -I{} bash -c {}

passed=0
failed=0
known_count=0
for name in "${names[@]}"; do
  log="$build/tests/$name.log"
  if [[ -n "${build_failed[$name]:-}" ]]; then
    result="build failed, see ${build_failed[$name]}"
  elif run_passed "$build/tests/$name.rc" "$log"; then
    echo "PASS $name $(grep -h '^MEASURE' "$log" | tr '\n' ' ')"
    [[ -n "${known[$name]:-}" ]] && echo "  $name passes but is listed in dv/known_failures.list"
    passed=$((passed + 1))
    continue
  else
    result="see $log"
  fi
  if [[ -n "${known[$name]:-}" ]]; then
    echo "KNOWN $name: ${known[$name]} ($result)"
    known_count=$((known_count + 1))
  else
    echo "FAIL $name ($result)"
    tail -3 "$log" 2> /dev/null
    failed=$((failed + 1))
  fi
done

echo "known failures: $known_count"
if [[ "$filter" == . ]]; then
  for name in "${!known[@]}"; do
    [[ "$name" == formal_* || -n "${binary[$name]:-}" ]] \
      || echo "  dv/known_failures.list names $name, which is no test"
  done
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
