#!/usr/bin/env bash
# Mutant table: draw one-line RTL faults, or apply each and run the test that should catch it
set -u

table=dv/mutants.tsv
count=${MUTANTS:-30}
seed=${MUTANT_SEED:-2026}
work=build/mutants

# Fixed operator list, tried in order from a row-dependent start
operators=(
  '==#!='
  '!=#=='
  '&&#||'
  '||#&&'
  ">=#>"
  " < # <= "
  " > # >= "
  " + 1# - 1"
  " - 1# + 1"
  "1'b1#1'b0"
  "1'b0#1'b1"
  " & # | "
  " | # & "
)

unit_of() {
  case "$1" in
    rtl/router/wp_mesh*) echo mesh ;;
    rtl/router/*) echo router ;;
    rtl/ni/wp_ni_targ*) echo ni_targ ;;
    rtl/ni/*) echo ni_init ;;
    rtl/cdc/*) echo cdc ;;
    rtl/dwc/*) echo dwc ;;
    rtl/regs/*) echo regs ;;
    *) echo top ;;
  esac
}

test_of() {
  local unit=$1
  if [ -f "dv/$unit/test.mk" ] && [ "$unit" != top ]; then echo "test-$unit"; else echo test-top; fi
}

# Candidate lines: statements of unit RTL, split into control and data. MUTANT_FILES, a path
# pattern such as 'rtl/router/*.sv', restricts a later draw to the files it matches.
candidates() {
  git ls-files 'rtl/*.sv' | grep -v '_pkg\.sv$' | while read -r file; do
    [ -z "${MUTANT_FILES:-}" ] || [[ "$file" == $MUTANT_FILES ]] || continue
    awk -v f="$file" '
      /^[[:space:]]*(\/\/|$)/ { next }
      /^[[:space:]]*(module|input|output|parameter|localparam|typedef|import|logic|wire|endmodule|`)/ { next }
      /(==|!=|&&|\|\||>=| < | > | \+ 1| - 1|1'\''b[01]| & | \| )/ {
        kind = ($0 ~ /(if \(|case|state|valid|ready|grant|credit|full|empty|count)/) ? "control" : "data"
        print kind "\t" f "\t" FNR
      }' "$file"
  done
}

draw() {
  if [ -f "$table" ]; then
    echo "mutants: adding rows to $table"
  fi
  local pool
  pool=$(mktemp)
  candidates >"$pool"
  local control=${MUTANTS_CONTROL:-$((count / 2))}
  local data=${MUTANTS_DATA:-$((count - control))}
  local rows=()
  local start=0
  [ -f "$table" ] && start=$(grep -oE '^[0-9]+' "$table" | sort -n | tail -1)
  for kind in control data; do
    local want=$control
    [ "$kind" = data ] && want=$data
    while IFS=$'\t' read -r _ file line; do
      [ "$want" -gt 0 ] || break
      if [ -f "$table" ] && grep -qF "$(printf '\t%s:%s\t' "$file" "$line")" "$table"; then continue; fi
      text=$(sed -n "${line}p" "$file")
      index=${#rows[@]}
      for attempt in $(seq 0 $((${#operators[@]} - 1))); do
        op=${operators[$(((index + attempt) % ${#operators[@]}))]}
        old=${op%%#*}
        new=${op#*#}
        if [[ "$text" == *"$old"* ]]; then
          mutated=${text/"$old"/"$new"}
          unit=$(unit_of "$file")
          rows+=("$(printf '%s\t%s\t%s\t%s:%s\t%s\t%s' "$((start + index + 1))" "$kind" "$unit" "$file" "$line" \
            "$(test_of "$unit")" "$(printf '%s' "$text" | sed 's/^[[:space:]]*//')")")
          rows[-1]+=$(printf '\t%s' "$(printf '%s' "$mutated" | sed 's/^[[:space:]]*//')")
          want=$((want - 1))
          break
        fi
      done
    done < <(grep "^$kind" "$pool" | shuf --random-source=<(yes "$seed"))
  done
  rm -f "$pool"
  if [ ! -f "$table" ]; then
    {
      echo "# Deliberate test bugs: one-line RTL faults for mutation testing, never applied to the design."
      echo "# Drawn by scripts/mutants.sh with shuf (seed $seed); rows leave only if they do not build or their line is gone."
      printf 'row\tkind\tunit\tlocation\ttest\told\tnew\n'
    } >"$table"
  fi
  printf '%s\n' "${rows[@]}" >>"$table"
  echo "mutants: ${#rows[@]} rows written to $table"
}

# Apply one row to a copy of the repository and run its test, then print its verdict
# Report a failure of the copy's tests, leaving out the cases that fail on the unmutated
# default build (dv/known_failures.txt), since they fail whatever the mutant does
known_cases=$(grep -v '^#' dv/known_failures.txt | cut -d' ' -f1 | sed -n 's#^\(default/\)\{0,1\}\([^/]*\)$#\2#p')
failed() {
  grep -E '^FAIL ' "$1" | awk '{ print $2 }' | grep -vxF -e "${known_cases:-^}" | grep -q . ||
    grep -qE 'Assertion failed|Verilog \$stop' "$1"
}

run_row() {
  local row=$1 kind unit location test old new
  IFS=$'\t' read -r _ kind unit location test old new < <(grep -P "^$row\t" "$table")
  local file=${location%%:*}
  local line=${location##*:}
  local copy=$work/$row
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv scripts lint cov "$copy"/

  # Let patch find the line, at its recorded number or the nearest line with the same text. The
  # blank in front of both texts lets -l match them at any indent.
  local applied
  if ! applied=$(printf -- '--- %s\n+++ %s\n@@ -%s,1 +%s,1 @@\n- %s\n+ %s\n' "$file" "$file" "$line" "$line" "$old" "$new" |
    patch -d "$copy" -p0 -N -l -F0 -r - --no-backup-if-mismatch 2>&1); then
    echo "mutant $row: line gone from $file (row to be removed)"
    echo "NOTBUILT mutant_$row"
    return
  fi
  local found
  found=$(sed -n 's/.*succeeded at \([0-9]*\).*/\1/p' <<<"$applied")
  [ -z "$found" ] || echo "mutant $row: line moved to $file:$found"
  echo "mutant $row: $unit $file:${found:-$line}, running $test"

  # Put the row's own make arguments last, so its BUILD overrides the default. An equivalence
  # row compares the copy against this repository, which MUTANT_GOLD names.
  local test_args
  read -r -a test_args <<<"$test"
  : >"$copy/run.log"
  timeout "${MUTANT_TIMEOUT:-1800}" make -C "$copy" --no-print-directory BUILD=default SEED=1 \
    JOBS="${MUTANT_BUILD_JOBS:-1}" MUTANT_GOLD="$PWD" "${test_args[@]}" >"$copy/run.log" 2>&1 &
  local pid=$!

  # Stop the test at its first failure, since one failing case decides the row. The signal
  # goes to timeout, which passes it to its whole process group.
  while kill -0 "$pid" 2>/dev/null; do
    if failed "$copy/run.log"; then
      echo "first failure seen" >>"$copy/run.log"
      kill "$pid"
      break
    fi
    sleep 2
  done
  wait "$pid"
  local status=$?
  if find "$copy/build" -name '*build.log' -exec grep -l '%Error' {} + 2>/dev/null | grep -q .; then
    echo "mutant $row: did not build (row to be removed)"
    echo "NOTBUILT mutant_$row"
  elif [ "$status" -eq 124 ]; then
    echo "mutant $row: wall-clock time-out, not a kill"
    echo "FAIL mutant_$row"
  elif failed "$copy/run.log" || grep -q 'watchdog' "$copy/run.log"; then
    echo "mutant $row: killed"
    echo "PASS mutant_$row"
  elif [ "$status" -eq 0 ] && grep -qE '^EQUIVALENT ' "$copy/run.log"; then
    echo "mutant $row: survived, proved equivalent"
    echo "PASS mutant_$row"
  elif grep -qE "^# waived $row:" "$table"; then
    echo "mutant $row: survived, waived as equivalent"
    echo "PASS mutant_$row"
  else
    echo "mutant $row: survived"
    echo "FAIL mutant_$row"
  fi
}

# Print the verdict of each row given, and fail when one survived or did not build
count() {
  local row verdicts=""
  for row in "$@"; do
    verdicts+=$(grep -hE '^(PASS|FAIL|NOTBUILT) ' "$work/$row.verdict" 2>/dev/null || echo "FAIL mutant_$row")$'\n'
  done
  printf '%s' "$verdicts"
  local killed survived unbuilt
  killed=$(grep -c '^PASS ' <<<"$verdicts")
  survived=$(grep -c '^FAIL ' <<<"$verdicts")
  unbuilt=$(grep -c '^NOTBUILT ' <<<"$verdicts")
  echo "mutants: $killed killed or waived, $survived survived, $unbuilt not built"
  [ "$survived" -eq 0 ] && [ "$unbuilt" -eq 0 ]
}

case "${1:-}" in
  draw) draw ;;
  run)
    # Keep the row's log beside its verdict and drop its copy, because forty copies with their
    # builds take several gigabytes. MUTANT_KEEP=1 keeps the copy for debugging.
    mkdir -p "$work"
    run_row "$2" >"$work/$2.verdict" 2>&1
    grep -vE '^(PASS|FAIL|NOTBUILT) ' "$work/$2.verdict"
    [ -f "$work/$2/run.log" ] && mv "$work/$2/run.log" "$work/$2.log"
    [ "${MUTANT_KEEP:-0}" = 1 ] || rm -rf "${work:?}/$2"
    ;;
  count)
    shift
    count "$@"
    ;;
  *)
    echo "usage: [MUTANT_FILES=PATTERN] scripts/mutants.sh draw | run ROW | count ROW..."
    exit 2
    ;;
esac
