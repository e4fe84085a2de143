#!/usr/bin/env bash
# Line and branch coverage of the RTL
set -u

out=build/coverage
data=$out/data
seed=1
flags=${VERILATOR_TB_FLAGS:?run through make coverage}
units="test-dwc test-cdc test-regs test-ni_init test-ni_targ test-router test-mesh"
start=$(date +%s)

rm -rf "$data" "$out"/*.log
mkdir -p "$data/top"

# Give each simulation its own data file, named when the case starts
sim_args() {
  mkdir -p "$data/$1"
  echo "+verilator+rand+reset+2 +verilator+seed+$seed +verilator+coverage+file+\$\$(mktemp -u -p $data/$1)"
}

# Run the unit targets with coverage flags, the 6x6 mesh left out
for target in $units; do
  echo "coverage: $target started"
  make --no-print-directory "$target" BUILD=default BUILD_DIR="$out" SEED=$seed \
    VERILATOR_TB_FLAGS="$flags" SIM_ARGS="$(sim_args "$target")" \
    MESH_VARIANTS="row1x4 mesh2x2" >"$out/$target.log" 2>&1 &
done

# Build the 2x2 harness with the dump hook and run its cases
(
  echo "coverage: test-top (2x2) started"
  make --no-print-directory "$out/harness/2x2/wp_harness" BUILD=default BUILD_DIR="$out" \
    VERILATOR_TB_FLAGS="$flags" HARNESS_SVA="$(echo dv/sva/*.sv) cov/wp_cov_dump.sv" \
    HARNESS_SRCS="$(echo dv/harness/*.cpp) cov/wp_cov_dump.cpp" || { echo "FAIL top_build"; exit 1; }
  cases=$(make --no-print-directory -s --eval 'print-%: ; @echo $($*)' print-HARNESS_CASES_2X2)
  printf '%s\n' $cases | xargs -P "$(nproc)" -I{} sh -c \
    "timeout 900 $out/harness/2x2/wp_harness --test {} --seed $seed +verilator+rand+reset+2 \
      +verilator+seed+$seed +verilator+coverage+file+$data/top/{}.dat >$out/harness/{}.log 2>&1; \
      if [ \$? -eq 0 ] && grep -q '^PASS {}' $out/harness/{}.log; then echo 'PASS top_{}'; \
      else echo 'FAIL top_{}'; fi"
) >"$out/test-top.log" 2>&1 &
wait

# Collect case verdicts
status=0
for target in $units test-top; do
  grep -E '^(PASS|FAIL) ' "$out/$target.log" | sed "s/^/  $target: /"
  if ! grep -qE '^PASS ' "$out/$target.log" || grep -qE '^FAIL ' "$out/$target.log"; then
    echo "coverage: $target has failures or no cases, see $out/$target.log"
    status=1
  fi
done

# Merge every data file into one and into an lcov info file
files=$(find "$data" -type f | sort)
if [ -z "$files" ]; then
  echo "FAIL coverage: no data files were written"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" $files >/dev/null || exit 1
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >/dev/null || exit 1

# Lines from the info file, rtl/ sources only
awk -v root="$PWD/" '
  /^SF:/ { file = substr($0, 4); sub("^" root, "", file); keep = (file ~ /^rtl\//)
           unit = file; sub(/^rtl\//, "", unit); sub(/\/.*$/, "", unit); if (unit ~ /\.sv$/) unit = "packages" }
  /^DA:/ && keep { split(substr($0, 4), field, ","); key = file ":" field[1]
                   if (!(key in seen)) { seen[key] = unit; total[unit]++ }
                   if (field[2] > 0 && !(key in hit)) { hit[key] = 1; covered[unit]++ } }
  END { for (u in total) printf "%s %d %d\n", u, covered[u], total[u] }
' "$out/merged.info" | sort >"$out/lines.txt"

# Branch arms from the data file: every if, else and case item point, summed over instances
tr '\001\002' '|=' <"$out/merged.dat" | awk -v root="$PWD/" '
  /^C / { split($0, part, "'"'"'"); count = part[3] + 0; n = split(part[2], kv, "|")
          file = ""; line = ""; col = ""; arm = ""
          for (i = 1; i <= n; i++) { eq = index(kv[i], "="); k = substr(kv[i], 1, eq - 1); v = substr(kv[i], eq + 1)
            if (k == "f") file = v; else if (k == "l") line = v; else if (k == "n") col = v; else if (k == "o") arm = v }
          sub("^" root, "", file)
          if (file !~ /^rtl\// || arm !~ /^(if|else|elsif|case)$/) next
          unit = file; sub(/^rtl\//, "", unit); sub(/\/.*$/, "", unit); if (unit ~ /\.sv$/) unit = "packages"
          key = file ":" line ":" col ":" arm
          if (!(key in seen)) { seen[key] = 1; total[unit]++ }
          if (count > 0 && !(key in hit)) { hit[key] = 1; covered[unit]++ } }
  END { for (u in total) printf "%s %d %d\n", u, covered[u], total[u] }
' | sort >"$out/branches.txt"

# Print the per-unit table and the totals
join -a1 -e0 -o 0,1.2,1.3,2.2,2.3 "$out/lines.txt" "$out/branches.txt" | awk '
  function pct(a, b) { return b ? sprintf("%.1f%%", 100 * a / b) : "-" }
  BEGIN { printf "%-10s %16s %8s %16s %8s\n", "unit", "lines", "", "branch arms", "" }
  { printf "%-10s %7d / %6d %8s %7d / %6d %8s\n", $1, $2, $3, pct($2, $3), $4, $5, pct($4, $5)
    lh += $2; lt += $3; bh += $4; bt += $5 }
  END { printf "%-10s %7d / %6d %8s %7d / %6d %8s\n", "total", lh, lt, pct(lh, lt), bh, bt, pct(bh, bt)
        printf "FIGURE coverage_lines: %.1f%% (target 90%%)\n", 100 * lh / lt
        printf "FIGURE coverage_branches: %.1f%% (target 90%%)\n", 100 * bh / bt }
'
# List the SVA cover properties, summed over instances
tr '\001\002' '|=' <"$out/merged.dat" | awk '
  /t=user/ { split($0, part, "'"'"'"); match(part[2], /\|o=[^|]*/); name = substr(part[2], RSTART + 3, RLENGTH - 3)
             match(part[2], /\|f=[^|]*/); file = substr(part[2], RSTART + 3, RLENGTH - 3); hits[file " " name] += part[3] }
  END { for (k in hits) printf "cover %s: %d hits\n", k, hits[k] }
' | sort
echo "coverage: per-line detail in $out/merged.info, run time $(($(date +%s) - start)) s"
exit $status
