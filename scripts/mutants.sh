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

# Candidate lines: statements of unit RTL, split into control and data
candidates() {
  git ls-files 'rtl/*.sv' | grep -v '_pkg\.sv$' | while read -r file; do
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

# Apply each row (or the rows named) to a copy of the repository and run its test
run() {
  mkdir -p "$work"
  local only=" $* "
  local killed=0 survived=0 unbuilt=0
  while IFS=$'\t' read -r row kind unit location test old new; do
    [[ "$row" =~ ^[0-9]+$ ]] || continue
    [ "$#" -eq 0 ] || [[ "$only" == *" $row "* ]] || continue
    file=${location%%:*}
    line=${location##*:}
    copy=$work/$row
    rm -rf "$copy"
    mkdir -p "$copy"
    cp -r Makefile rtl dv scripts lint "$copy"/
    current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
    if [ "$current" != "$old" ]; then
      echo "mutant $row: line changed at $location (row to be removed)"
      unbuilt=$((unbuilt + 1))
      continue
    fi
    indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^[:space:]].*//')
    NEW="$indent$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' "$copy/$file"
    echo "mutant $row: $unit $location, running $test"
    timeout "${MUTANT_TIMEOUT:-900}" make -C "$copy" --no-print-directory "$test" BUILD=default SEED=1 \
      >"$copy/run.log" 2>&1
    status=$?
    if grep -qE '^FAIL |Assertion failed|Verilog \$stop' "$copy/run.log"; then
      echo "mutant $row: killed"
      killed=$((killed + 1))
    elif [ "$status" -eq 124 ]; then
      echo "mutant $row: wall-clock time-out, not a kill"
      survived=$((survived + 1))
    elif [ "$status" -ne 0 ]; then
      echo "mutant $row: did not build (row to be removed)"
      unbuilt=$((unbuilt + 1))
    else
      echo "mutant $row: survived"
      survived=$((survived + 1))
    fi
  done <"$table"
  echo "mutants: $killed killed, $survived survived, $unbuilt not built"
  [ "$survived" -eq 0 ]
}

case "${1:-}" in
  draw) draw ;;
  run)
    shift
    run "$@"
    ;;
  *)
    echo "usage: scripts/mutants.sh draw | run [ROW...]"
    exit 2
    ;;
esac
