#!/usr/bin/env bash
# Mesh case runner
set -u

build_dir=$1
jobs=$2
limit=$3
sim_args=$4
shift 4

# Start every case given as variant:case:label, at most jobs at a time
running=0
for spec in "$@"; do
  IFS=: read -r variant name label <<<"$spec"
  binary="$build_dir/$variant/tb_mesh"
  log="$build_dir/$variant/$name.log"
  if [ ! -x "$binary" ]; then
    echo "ERROR $variant did not build" >"$log"
    continue
  fi
  echo "test-mesh: running $label"
  # Give every case its own coverage data file when the build is instrumented
  coverage=()
  [ -z "${COV_DATA:-}" ] || coverage=("+verilator+coverage+file+$(mktemp -u -p "$COV_DATA")")

  # Flush every line, so a case stopped by the time-out still leaves its log
  # shellcheck disable=SC2086
  (timeout "$limit" stdbuf -oL "$binary" +case="$name" $sim_args "${coverage[@]}" >"$log" 2>&1; echo $? >"$log.status") &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Report in the order given
failed=0
for spec in "$@"; do
  IFS=: read -r variant name label <<<"$spec"
  log="$build_dir/$variant/$name.log"
  status=$(cat "$log.status" 2>/dev/null || echo 1)
  grep -vE "^(PASS|FAIL) " "$log" | grep -v "^- " | tail -n 40
  if [ "$status" -eq 0 ] && grep -qx "PASS $name" "$log"; then
    echo "PASS $label"
  else
    echo "FAIL $label"
    failed=1
  fi
done
exit $failed
