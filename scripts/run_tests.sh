#!/usr/bin/env bash
# Run test targets on each build in parallel and count the results
set -u

builds=${BUILDS:-"default min"}
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
independent=" ${BUILD_INDEPENDENT:-} "
known_file=dv/known_failures.txt
log_dir=build/logs
mkdir -p "$log_dir"

# Targets with the longest builds go first so they never finish last
heavy=" test-top test-mesh test-mutants "

is_known() {
  [ -f "$known_file" ] && grep -v '^#' "$known_file" | cut -d' ' -f1 | grep -qxF "$1"
}

# List every target and build pair, heavy targets first
pairs=()
for pass in heavy light; do
  for target in "$@"; do
    if [[ "$heavy" == *" $target "* ]]; then
      [ "$pass" = heavy ] || continue
    else
      [ "$pass" = light ] || continue
    fi
    for build in $builds; do
      if [[ "$independent" == *" $target "* && "$build" != "${builds%% *}" ]]; then
        continue
      fi
      pairs+=("$target $build")
    done
  done
done

# Run the pairs, heavy targets with four threads and the others with two
slots=$((jobs / 2 > 0 ? jobs / 2 : 1))
echo "tests: ${#pairs[@]} target runs, $slots at a time, seed $seed"
start=$(date +%s)
export seed log_dir start heavy
printf '%s\n' "${pairs[@]}" | xargs -P "$slots" -L 1 sh -c '
  log="$log_dir/$0.$1.log"
  threads=2
  case "$heavy" in *" $0 "*) threads=4 ;; esac
  echo "=== $0 ($1 build) started"
  make --no-print-directory "$0" BUILD="$1" SEED="$seed" JOBS=$threads >"$log" 2>&1
  echo $? >"$log.status"
  echo "=== $0 ($1 build) finished after $(( $(date +%s) - start )) s"'

passed=0
failed=0
known=0
failures=()
figures=()

# Collect verdicts and figures in the order of the target list
for target in "$@"; do
  for build in $builds; do
    log="$log_dir/$target.$build.log"
    [ -f "$log.status" ] || continue
    if [[ "$independent" == *" $target "* && "$build" != "${builds%% *}" ]]; then
      continue
    fi
    status=$(cat "$log.status")
    echo "=== $target ($build build, seed $seed)"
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
echo "Wall time: $(( $(date +%s) - start )) s"
echo "Known failures (listed in dv/known_failures.txt): $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
