# Shell functions shared by run_tests.sh and coverage.sh.

trim() {
  sed 's/^[[:space:]]*//; s/[[:space:]]*$//' <<< "$1"
}

# Fills the associative array known (test name to reason) from
# dv/known_failures.list, which must exist.
read_known() {
  [[ -f dv/known_failures.list ]] || { echo "FAIL: dv/known_failures.list is missing"; return 1; }
  local name reason
  while IFS='|' read -r name reason; do
    name=$(trim "$name")
    [[ -z "$name" || "$name" == \#* ]] && continue
    known[$name]=$(trim "$reason")
  done < dv/known_failures.list
}

# True when a run exited 0 and the last summary line of its log reports at
# least one check passed and none failed.
run_passed() {
  local rc_file=$1 log=$2 summary
  [[ "$(cat "$rc_file" 2> /dev/null)" == 0 ]] || return 1
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" 2> /dev/null | tail -1)
  [[ "$summary" =~ ^([0-9]+)\ passed,\ 0\ failed ]] && ((BASH_REMATCH[1] > 0))
}
