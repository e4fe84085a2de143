#!/usr/bin/env bash
# Coverage report of the test runs
set -u

out=build/cov
data=$out/data
logs=build/logs
exclusions=cov/exclusions.tsv
cover_points=cov/cover_points.tsv
target_percent=90
status=0

# Merge every data file into one and into an lcov info file
files=$(find "$data" -type f 2>/dev/null | sort)
if [ -z "$files" ]; then
  echo "coverage: no data files in $data, so make test did not run instrumented"
  echo "FAIL coverage"
  exit 1
fi
echo "coverage: merging $(echo "$files" | wc -l) data files"
rm -f "$out"/merged.* "$out"/*.txt
verilator_coverage --write "$out/merged.dat" $files >/dev/null || { echo "FAIL coverage"; exit 1; }
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >/dev/null || { echo "FAIL coverage"; exit 1; }

# Resolve each exclusion to its lines. The first and last line of a range are found by their
# text, so the ranges follow edits of the RTL. An exclusion that matches nothing fails the run.
: >"$out/excluded.txt"
while IFS=$'\t' read -r file first last reason; do
  case $file in '' | '#'*) continue ;; esac
  if [ -z "${reason:-}" ]; then
    echo "coverage: exclusion without a reason: $file $first"
    status=1
    continue
  fi
  lines=$(awk -v first="$first" -v last="$last" '
    function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }
    !open && index(trim($0), first) == 1 { open = 1; found++ }
    open { print NR; if (last == "-" || index(trim($0), last) == 1) open = 0 }
    END { if (found != 1 || open) exit 1 }
  ' "$file" 2>/dev/null)
  if [ $? -ne 0 ] || [ -z "$lines" ]; then
    echo "coverage: exclusion does not match exactly one range: $file \"$first\""
    status=1
    continue
  fi
  printf "$file %s\n" $lines >>"$out/excluded.txt"
done <"$exclusions"

# Count lines and branch arms of rtl/ per unit, with and without the exclusions. A line counts
# as covered when any point on it was hit, and a branch arm when its if, elsif, else or case
# point was hit, every instance summed.
tr '\001\002' '|=' <"$out/merged.dat" | awk -v root="$PWD/" -v holes="$out/holes.txt" \
  -v excluded_file="$out/excluded.txt" '
  function unit_of(file, u) { u = file; sub(/^rtl\//, "", u); sub(/\/.*$/, "", u)
                              return (u ~ /\.sv$/) ? "packages" : u }
  BEGIN { while ((getline entry < excluded_file) > 0) { split(entry, part, " "); excluded[part[1] ":" part[2]] = 1 } }
  /^SF:/ { file = substr($0, 4); sub("^" root, "", file); info = 1; next }
  /^DA:/ { if (file !~ /^rtl\//) next
           split(substr($0, 4), field, ","); key = file ":" field[1]
           if (!(key in line_seen)) { line_seen[key] = unit_of(file) }
           if (field[2] > 0) line_hit[key] = 1
           next }
  /^C / { split($0, part, "'"'"'"); count = part[3] + 0; n = split(part[2], kv, "|")
          f = ""; l = ""; col = ""; arm = ""
          for (i = 1; i <= n; i++) { eq = index(kv[i], "="); k = substr(kv[i], 1, eq - 1); v = substr(kv[i], eq + 1)
            if (k == "f") f = v; else if (k == "l") l = v; else if (k == "n") col = v; else if (k == "o") arm = v }
          sub("^" root, "", f)
          if (f !~ /^rtl\// || arm !~ /^(if|else|elsif|case)$/) next
          key = f ":" l ":" col ":" arm
          if (!(key in arm_seen)) { arm_seen[key] = unit_of(f); arm_line[key] = f ":" l }
          if (count > 0) arm_hit[key] = 1 }
  END {
    for (key in line_seen) { u = line_seen[key]; lt[u]++; if (key in line_hit) lh[u]++
      if (!(key in excluded)) { xlt[u]++; if (key in line_hit) xlh[u]++; else print "line " key > holes } }
    for (key in arm_seen) { u = arm_seen[key]; bt[u]++; if (key in arm_hit) bh[u]++
      if (!(arm_line[key] in excluded)) { xbt[u]++; if (key in arm_hit) xbh[u]++; else print "branch " key > holes } }
    for (u in lt) printf "%s %d %d %d %d %d %d %d %d\n", u, lh[u], lt[u], bh[u], bt[u], xlh[u], xlt[u], xbh[u], xbt[u]
  }
' "$out/merged.info" - | sort >"$out/units.txt"
sort -t: -k1,1 -k2,2n -o "$out/holes.txt" "$out/holes.txt" 2>/dev/null

# Print the per-unit table and the totals
figures=$(awk -v target=$target_percent '
  function pct(a, b) { return b ? sprintf("%5.1f%%", 100 * a / b) : "     -" }
  function row(name, v) {
    printf "%-9s %5d/%-5d %s %5d/%-5d %s %5d/%-5d %s %5d/%-5d %s\n", name, v[2], v[3], pct(v[2], v[3]),
      v[6], v[7], pct(v[6], v[7]), v[4], v[5], pct(v[4], v[5]), v[8], v[9], pct(v[8], v[9]) }
  BEGIN { printf "%-9s %-18s %-18s %-18s %-18s\n", "unit", "lines", "with exclusions", "branch arms",
            "with exclusions" }
  { for (i = 2; i <= 9; i++) { v[i] = $i; sum[i] += $i }; row($1, v) }
  END { row("total", sum)
        printf "FIGURE coverage_lines: %.1f%% with exclusions, %.1f%% without (target %d%%)\n",
          100 * sum[6] / sum[7], 100 * sum[2] / sum[3], target
        printf "FIGURE coverage_branches: %.1f%% with exclusions, %.1f%% without (target %d%%)\n",
          100 * sum[8] / sum[9], 100 * sum[4] / sum[5], target
        below = (100 * sum[6] < target * sum[7]) || (100 * sum[8] < target * sum[9])
        printf "BELOW %d\n", below }
' "$out/units.txt")
echo "$figures" | grep -v '^BELOW '
if [ "$(echo "$figures" | sed -n 's/^BELOW //p')" != 0 ]; then
  echo "coverage: lines or branches below $target_percent%, unhit lines in $out/holes.txt"
  status=1
fi

# Sum the hits of every SVA cover property by its label
tr '\001\002' '|=' <"$out/merged.dat" | awk '
  /\|t=user\|/ { split($0, part, "'"'"'"); match(part[2], /\|o=[^|]*/)
                 hits[substr(part[2], RSTART + 3, RLENGTH - 3)] += part[3] }
  END { for (name in hits) print name, hits[name] }
' | sort >"$out/covers.txt"

# Check the cover points of the test plan. Each needs every cover property it names hit and
# every case it names passed.
missed=0
while IFS=$'\t' read -r point evidence _; do
  case $point in '' | '#'*) continue ;; esac
  reached=1
  detail=""
  for item in $evidence; do
    case $item in
      cover:*)
        hits=$(awk -v name="${item#cover:}" '$1 == name { print $2 }' "$out/covers.txt")
        detail="$detail ${item#cover:}=${hits:-absent}"
        [ "${hits:-0}" -gt 0 ] || reached=0
        ;;
      pass:*)
        if grep -qE "^PASS ${item#pass:}( |\$)" "$logs"/*.log; then
          detail="$detail ${item#pass:}=passed"
        else
          detail="$detail ${item#pass:}=not-passed"
          reached=0
        fi
        ;;
      *)
        detail="$detail $item=unknown"
        reached=0
        ;;
    esac
  done
  if [ $reached -eq 1 ]; then
    echo "cover point $point: reached ($detail )"
  else
    echo "cover point $point: MISSED ($detail )"
    missed=$((missed + 1))
  fi
done <"$cover_points"
[ $missed -eq 0 ] || status=1

echo "coverage: merged data in $out/merged.dat, unhit lines in $out/holes.txt"
if [ $status -eq 0 ]; then
  echo "PASS coverage"
else
  echo "FAIL coverage"
fi
exit $status
