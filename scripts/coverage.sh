#!/bin/bash
# Coverage run: every test of dv/tests.list with line, branch and cover-point
# coverage, merged and checked against the sign-off limits.
set -uo pipefail
build=${1:-build}
out="$build/coverage"
build_jobs=${COVERAGE_BUILD_JOBS:-2}
sim_jobs=${COVERAGE_SIM_JOBS:-3}
mkdir -p "$out/obj" "$out/dat" "$out/logs"
rm -f "$out"/dat/*.dat "$out"/logs/*.rc

# Whole-file exclusions are also left out of the build, because the generated
# tables alone would add some 300,000 points and many minutes to every compile.
# Verilator files the points of an included function under the line that
# includes it, so an excluded header is switched off at each `include.
vlt="$out/coverage_off.vlt"
{
  echo '`verilator_config'
  awk -F'|' '!/^#/ && $2 ~ /^ *\* *$/ {gsub(/ /, "", $1); print $1}' dv/coverage_exclusions.list \
    | while read -r file; do
      echo "coverage_off -file \"*$file\""
      if [[ "$file" == *.vh ]]; then
        grep -n "^ *\`include \"$(basename "$file")\"" rtl/*/*.v dv/unit/*/*.sv dv/tb/*.sv \
          | awk -F: '{print "coverage_off -file \"*" $1 "\" -lines " $2}'
      fi
    done
} > "$vlt"

# object folders are keyed by the sources' contents as well as the command
tree_key=$(cat rtl/include/* rtl/*/*.v dv/checkers/*.sv dv/unit/*/*.sv dv/tb/*.sv dv/tb/*/* "$vlt" \
  2> /dev/null | md5sum | cut -c1-8)

# unit tests first, then the top level, in the order of the list
mapfile -t entries < <(grep -v -e '^#' -e '^\s*$' dv/tests.list | grep -v '^top_')
mapfile -t -O "${#entries[@]}" entries < <(grep '^top_' dv/tests.list \
  | awk '/_random /{print; next} {rest = rest $0 "\n"} END {printf "%s", rest}')

# simulations start as soon as their binary is built, at most sim_jobs at once
queue="$out/queue"
rm -f "$queue"
mkfifo "$queue"
xargs -P "$sim_jobs" -d '\n' -I{} bash -c {} < "$queue" &
runner=$!
exec 3> "$queue"

start=$(date +%s)
names=()
declare -A build_of runs_of
unit_builds=()
top_builds=()
for entry in "${entries[@]}"; do
  IFS='|' read -r name top params sources runargs vflags <<< "$entry"
  name=$(echo "$name" | xargs)
  top=$(echo "$top" | xargs)
  names+=("$name")
  key=$(echo "$tree_key $top $params $sources $vflags" | md5sum | cut -c1-12)
  objdir="$out/obj/$top-$key"
  if [[ -z "${build_of[$objdir]:-}" ]]; then
    build_of[$objdir]="$top|$params|$sources|$vflags"
    if [[ "$name" == top_* ]]; then top_builds+=("$objdir"); else unit_builds+=("$objdir"); fi
  fi
  runs_of[$objdir]+="$name|$runargs"$'\n'
done

# build one binary, then queue its tests
build_and_queue() {
  local objdir=$1 top params sources vflags name runargs
  IFS='|' read -r top params sources vflags <<< "${build_of[$objdir]}"
  top=$(echo "$top" | xargs)
  if [[ ! -x "$objdir/V$top" ]]; then
    echo "building $top ($(echo "$params" | xargs))"
    # shellcheck disable=SC2086
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --coverage-line --coverage-user \
      --x-assign unique --x-initial unique -j "$build_jobs" \
      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      "$vlt" -F rtl/sjp.f $vflags $params $sources dv/checkers/*.sv \
      --top-module "$top" -Mdir "$objdir" > "$objdir.build.log" 2>&1
  fi
  while IFS='|' read -r name runargs; do
    [[ -z "$name" ]] && continue
    if [[ ! -x "$objdir/V$top" ]]; then
      echo "build failed: $objdir.build.log" > "$out/logs/$name.log"
      echo 99 > "$out/logs/$name.rc"
      continue
    fi
    echo "timeout 3600 $objdir/V$top +verilator+rand+reset+2 $runargs" \
      "+verilator+coverage+file+$out/dat/$name.dat > $out/logs/$name.log 2>&1;" \
      "echo \$? > $out/logs/$name.rc" >&3
  done <<< "${runs_of[$objdir]}"
}

# unit and top-level binaries build side by side, one build at a time each
(for objdir in "${unit_builds[@]}"; do build_and_queue "$objdir"; done) &
units=$!
(for objdir in "${top_builds[@]}"; do build_and_queue "$objdir"; done) &
tops=$!
wait "$units" "$tops"
exec 3>&-
wait "$runner"
rm -f "$queue"

# test results, a failure listed in dv/known_failures.list does not fail the run
declare -A known
while IFS='|' read -r name reason; do
  name=$(echo "$name" | xargs)
  [[ -z "$name" || "$name" == \#* ]] && continue
  known[$name]=$(echo "$reason" | xargs)
done < dv/known_failures.list
failed=0
for name in "${names[@]}"; do
  log="$out/logs/$name.log"
  if [[ "$(cat "$out/logs/$name.rc" 2> /dev/null)" == 0 ]] \
      && grep -Eq "^[0-9]+ passed, 0 failed" "$log" && [[ -s "$out/dat/$name.dat" ]]; then
    echo "PASS $name"
  elif [[ -n "${known[$name]:-}" ]]; then
    echo "KNOWN $name: ${known[$name]}"
  else
    echo "FAIL $name (see $log)"
    failed=$((failed + 1))
  fi
done
echo "tests run in $(($(date +%s) - start)) s, $failed failed"

# merge, annotate and check
dats=("$out"/dat/*.dat)
[[ -e "${dats[0]}" ]] || { echo "no coverage data"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${dats[@]}" || exit 1
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/annotate.log" || exit 1
python3 scripts/coverage_summary.py "$out/merged.dat" dv/coverage_exclusions.list \
  "$out/uncovered.txt"
summary=$?
[[ $failed -eq 0 && $summary -eq 0 ]]
