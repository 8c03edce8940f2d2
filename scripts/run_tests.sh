#!/bin/bash
# Build and run every test of dv/tests.list. A failing test named in
# dv/known_failures.list is reported as known and does not fail the run.
set -uo pipefail
build=${1:-build}
filter=${2:-.}
jobs=$(nproc)
mkdir -p "$build/tests" "$build/obj"
passed=0
failed=0
known_count=0
# object folders are keyed by the sources' contents as well as the command
tree_key=$(cat rtl/include/* rtl/*/*.v dv/checkers/*.sv dv/unit/*/*.sv dv/tb/*.sv dv/tb/*/* 2> /dev/null | md5sum | cut -c1-8)
declare -A known
while IFS='|' read -r name reason; do
  name=$(echo "$name" | xargs)
  [[ -z "$name" || "$name" == \#* ]] && continue
  known[$name]=$(echo "$reason" | xargs)
done < dv/known_failures.list

record_failure() {
  if [[ -n "${known[$1]:-}" ]]; then
    echo "KNOWN $1: ${known[$1]}"
    known_count=$((known_count + 1))
  else
    echo "FAIL $1 ($2)"
    failed=$((failed + 1))
  fi
}

# fields: name | top module | parameters | sources | run arguments | extra Verilator flags
while IFS='|' read -r name top params sources runargs vflags; do
  name=$(echo "$name" | xargs)
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ "$name" =~ $filter ]] || continue
  top=$(echo "$top" | xargs)
  key=$(echo "$tree_key $top $params $sources $vflags" | md5sum | cut -c1-12)
  objdir="$build/obj/$top-$key"
  log="$build/tests/$name.log"
  if [[ ! -x "$objdir/V$top" ]]; then
    # shellcheck disable=SC2086
    if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique -j "$jobs" \
        -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
        -F rtl/sjp.f $vflags $params $sources dv/checkers/*.sv \
        --top-module "$top" -Mdir "$objdir" > "$objdir.build.log" 2>&1; then
      record_failure "$name" "build, see $objdir.build.log"
      continue
    fi
  fi
  # shellcheck disable=SC2086
  if timeout 900 "$objdir/V$top" +verilator+rand+reset+2 $runargs > "$log" 2>&1 \
      && grep -Eq "^[0-9]+ passed, 0 failed" "$log"; then
    echo "PASS $name $(grep -h '^MEASURE' "$log" | tr '\n' ' ')"
    passed=$((passed + 1))
  else
    tail -3 "$log"
    record_failure "$name" "see $log"
  fi
done < dv/tests.list

echo "known failures: $known_count"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
