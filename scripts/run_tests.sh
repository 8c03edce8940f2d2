#!/bin/bash
# Build and run the tests of a list (dv/tests.list), or those whose name matches $2.
set -uo pipefail
build=${1:-build}
filter=${2:-.}
list=${3:-dv/tests.list}
jobs=${JOBS:?JOBS must give the number of cores}
mkdir -p "$build/tests" "$build/obj"
build=$(cd "$build" && pwd)

# every test writes line, branch and cover-point data for make coverage
coverage=$(bash scripts/coverage.sh --config "$build") || exit 1

source scripts/lib.sh
declare -A known
read_known || exit 1
[[ -f "$list" ]] || { echo "FAIL: $list is missing"; exit 1; }

# object folders are keyed by the sources' contents as well as the command
tree_key=$(cat rtl/*.f rtl/include/* rtl/*/*.v dv/checkers/*.sv dv/unit/*/*.sv dv/tb/*.sv dv/tb/*/* \
  2> /dev/null | md5sum | cut -c1-8)

# gcc takes some 20 minutes on the top-level testbench once every task and wide
# operation is expanded into its one initial block, so we keep them out of line.
# The unit models compile in two thirds of the time with these flags and run no
# slower.
verilate="verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style"
verilate+=" --x-assign unique --x-initial unique -j 1 --output-groups 0 -fno-inline-funcs-eager"
verilate+=" -fno-expand $coverage"
compile="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Verilator's runtime objects are the same for every model, so we compile them
# once from an empty module and copy them into each model's folder. They are
# dated after the copy, because make would otherwise rebuild them from the
# model's newer makefile.
runtime="$build/obj/runtime-$(echo "$verilate $compile $(verilator --version)" | md5sum | cut -c1-8)"

# One make rule per model and per test, so that make -j keeps every core busy,
# the compiler joining its jobserver. make starts the runs in list order, so the
# longest come first there.
names=()
declare -A binary
stem="$build/tests/$(basename "$list" .list)"
rules="$stem.mk"
models="$stem.models"
: > "$models"
# bash's time keyword writes each build's and run's seconds (wall, user, system)
{
  echo "SHELL := /bin/bash"
  echo "export TIMEFORMAT := %R %U %S"
  echo ".PHONY: all"
  echo "all:"
  echo "$runtime/done:"
  echo "	@mkdir -p $runtime && printf 'module sjp_runtime;\\ninitial #1 \$\$finish;\\nendmodule\\n' \\"
  echo "	  > $runtime/sjp_runtime.v"
  echo "	@{ time { $verilate $runtime/sjp_runtime.v --top-module sjp_runtime -Mdir $runtime \\"
  echo "	  > $runtime.build.log 2>&1 && \$(MAKE) -s -C $runtime -f Vsjp_runtime.mk $compile \\"
  echo "	  \$\$(sed -n 's/^  \\(verilated[a-z_]*\\) \\\\\$\$/\\1.o/p' $runtime/Vsjp_runtime_classes.mk) \\"
  echo "	  >> $runtime.build.log 2>&1; }; } 2> $runtime.time && touch \$@"
} > "$rules"
while IFS='|' read -r name top params sources runargs vflags; do
  name=$(trim "$name")
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ "$name" =~ $filter ]] || continue
  top=$(trim "$top")
  arguments=$(trim "-F rtl/sjp.f $vflags $params $sources dv/checkers/*.sv --top-module $top")
  key=$(echo "$tree_key $arguments $coverage" | md5sum | cut -c1-12)
  objdir="$build/obj/$top-$key"
  names+=("$name")
  binary[$name]="$objdir/V$top"
  echo "$name|$objdir|$top|$verilate $arguments|$compile|$(trim "$runargs")" >> "$models"
  if ! grep -q "^$objdir/V$top:" "$rules"; then
    cat >> "$rules" << EOF
$objdir/V$top: $runtime/done
	@echo "build $top-$key"
	@{ time { $verilate $arguments -Mdir $objdir > $objdir.build.log 2>&1 && \\
	  cp $runtime/verilated*.o $runtime/verilated*.d $objdir/ && touch $objdir/verilated*.o && \\
	  \$(MAKE) -s -C $objdir -f V$top.mk V$top $compile >> $objdir.build.log 2>&1; }; } 2> $objdir.time
EOF
  fi
  cat >> "$rules" << EOF
all: run-$name
.PHONY: run-$name
run-$name: $objdir/V$top
	@rm -f $build/tests/$name.dat; { time { timeout 1200 $objdir/V$top +verilator+rand+reset+2 \\
	  $runargs +verilator+coverage+file+$build/tests/$name.dat > $build/tests/$name.log 2>&1; \\
	  echo \$\$? > $build/tests/$name.rc; }; } 2> $build/tests/$name.time; echo "ran $name"
EOF
done < "$list"
if [[ ${#names[@]} -eq 0 ]]; then
  echo "FAIL: no test of $list matches '$filter'"
  echo "0 passed, 1 failed"
  exit 1
fi

for name in "${names[@]}"; do rm -f "$build/tests/$name.rc"; done
start=$(date +%s)
make -k -j "$jobs" -f "$rules" all > "$stem.log" 2>&1
echo "built and ran ${#names[@]} tests in $(($(date +%s) - start)) s on $jobs cores"
cpu() { cat "$@" 2> /dev/null | awk '{s += $2 + $3} END {printf "%d", s}'; }
echo "processor time: $(cpu $runtime.time $(cut -d'|' -f2 "$models" | sort -u | sed 's/$/.time/')) s in model builds," \
  "$(cpu $(for name in "${names[@]}"; do echo "$build/tests/$name.time"; done)) s in runs"

passed=0
failed=0
known_count=0
for name in "${names[@]}"; do
  log="$build/tests/$name.log"
  if [[ ! -x "${binary[$name]}" ]]; then
    result="build failed, see ${binary[$name]%/*}.build.log"
  elif run_passed "$build/tests/$name.rc" "$log"; then
    echo "PASS $name $(grep -h '^MEASURE' "$log" | tr '\n' ' ')"
    [[ -n "${known[$name]:-}" ]] && echo "  $name passes but is listed in dv/known_failures.list"
    passed=$((passed + 1))
    continue
  else
    result="see $log"
  fi
  # a known failure must still build, or its failure says nothing
  if [[ -n "${known[$name]:-}" && -x "${binary[$name]}" ]]; then
    echo "KNOWN $name: ${known[$name]} ($result)"
    known_count=$((known_count + 1))
  else
    echo "FAIL $name ($result)"
    tail -3 "$log" 2> /dev/null
    failed=$((failed + 1))
  fi
done

echo "known failures: $known_count"
if [[ "$filter" == . && "$list" == dv/tests.list ]]; then
  for name in "${!known[@]}"; do
    [[ "$name" == formal_* || -n "${binary[$name]:-}" ]] \
      || echo "  dv/known_failures.list names $name, which is no test"
  done
fi
echo "$passed passed, $failed failed" | tee "$stem.summary"
[[ $failed -eq 0 ]]
