#!/usr/bin/env bash
# Test summary
set -u

logs=build/logs
known_file=dv/known_failures.txt
passed=0
failed=0
known=0
failures=()
figures=()
cpu_total=0

is_known() {
  grep -v '^#' "$known_file" | cut -d' ' -f1 | grep -qxF "$1"
}

# Count the verdicts of every target run given as target.build
for run in "$@"; do
  target=${run%.*}
  build=${run##*.}
  log=$logs/$run.log

  # Add the processor time of the run, written beside its log by GNU time
  cpu=$(awk 'END { if (NF == 2) printf "%.0f", $1 + $2 }' "$log.cpu" 2>/dev/null)
  if [ -n "$cpu" ]; then
    echo "=== $target ($build build), $cpu s of processor time"
    cpu_total=$((cpu_total + cpu))
  else
    echo "=== $target ($build build)"
  fi

  # Count a run whose status was never written (a full disk, a killed job) as a failure
  status=$(cat "$log.status" 2>/dev/null)
  if ! [[ "$status" =~ ^[0-9]+$ ]]; then
    failed=$((failed + 1))
    failures+=("$build/$target (no exit status; see $log)")
    [ -f "$log" ] && tail -n 20 "$log" | sed 's/^/    | /'
    continue
  fi

  grep -E '^(PASS|FAIL|FIGURE) ' "$log" | sed 's/^/    /'
  while read -r verdict name _; do
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    elif is_known "$build/$name" || is_known "$name"; then
      known=$((known + 1))
    else
      failed=$((failed + 1))
      failures+=("$build/$name")
    fi
  done < <(grep -E '^(PASS|FAIL) ' "$log")
  while read -r line; do
    figures+=("$build: ${line#FIGURE }")
  done < <(grep -E '^FIGURE ' "$log")

  # Fail a run that stopped without a verdict or ran no case
  if [ "$status" -ne 0 ] && ! grep -qE '^FAIL ' "$log"; then
    failed=$((failed + 1))
    failures+=("$build/$target (exit $status, no verdict; see $log)")
    tail -n 20 "$log" | sed 's/^/    | /'
  elif ! grep -qE '^(PASS|FAIL) ' "$log"; then
    failed=$((failed + 1))
    failures+=("$build/$target (ran no case)")
  fi
done

echo
echo "Figures:"
for figure in "${figures[@]}"; do echo "  $figure"; done
if [ "${#failures[@]}" -ne 0 ]; then
  echo "Failures:"
  for failure in "${failures[@]}"; do echo "  $failure"; done
fi
if [ "${OBJCACHE:-}" = ccache ]; then
  ccache --print-stats | awk '/^(direct|preprocessed)_cache_hit\t/ { hit += $2 } /^cache_miss\t/ { miss = $2 }
    END { printf "Compiler cache: %d of %d compiles reused\n", hit, hit + miss }'
fi
[ "$cpu_total" -eq 0 ] || echo "Processor time of the test runs: $cpu_total s"
echo "Known failures (listed in $known_file): $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
