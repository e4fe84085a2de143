#!/usr/bin/env bash
# Run test targets on each build and count the results
set -u

builds=${BUILDS:-"default min"}
seed=${SEED:-1}
independent=" ${BUILD_INDEPENDENT:-} "
known_file=dv/known_failures.txt
log_dir=build/logs
mkdir -p "$log_dir"

passed=0
failed=0
known=0
failures=()
figures=()

is_known() {
  [ -f "$known_file" ] && grep -v '^#' "$known_file" | cut -d' ' -f1 | grep -qxF "$1"
}

for target in "$@"; do
  for build in $builds; do
    if [[ "$independent" == *" $target "* && "$build" != "${builds%% *}" ]]; then
      continue
    fi
    log="$log_dir/$target.$build.log"
    echo "=== $target ($build build, seed $seed)"
    make --no-print-directory "$target" BUILD="$build" SEED="$seed" >"$log" 2>&1
    status=$?
    grep -E '^(PASS|FAIL|FIGURE) ' "$log" | sed 's/^/    /'
    cases=$(grep -cE '^(PASS|FAIL) ' "$log")
    while read -r verdict name _; do
      [ -n "$verdict" ] || continue
      full="$build/$name"
      if [ "$verdict" = PASS ]; then
        passed=$((passed + 1))
      elif is_known "$full" || is_known "$name"; then
        known=$((known + 1))
      else
        failed=$((failed + 1))
        failures+=("$full")
      fi
    done < <(grep -E '^(PASS|FAIL) ' "$log")
    while read -r line; do
      figures+=("$build: ${line#FIGURE }")
    done < <(grep -E '^FIGURE ' "$log")
    if [ "$status" -ne 0 ] && ! grep -qE '^FAIL ' "$log"; then
      failed=$((failed + 1))
      failures+=("$build/$target (exit $status, no verdict; see $log)")
      tail -n 20 "$log" | sed 's/^/    | /'
    elif [ "$cases" -eq 0 ]; then
      failed=$((failed + 1))
      failures+=("$build/$target (ran no case)")
    fi
  done
done

echo
echo "Figures:"
for figure in "${figures[@]}"; do echo "  $figure"; done
if [ "${#failures[@]}" -ne 0 ]; then
  echo "Failures:"
  for failure in "${failures[@]}"; do echo "  $failure"; done
fi
echo "Known failures (listed in dv/known_failures.txt): $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
