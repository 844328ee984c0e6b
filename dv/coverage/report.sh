#!/usr/bin/env bash
# usage: report.sh OUT MIN
# reads OUT/merged.dat, writes the summary, the lcov files and the annotated sources to OUT
set -uo pipefail
cd "$(dirname "$0")/../.."

out=$1
min=$2
merged=$out/merged.dat
verilator_coverage=${VERILATOR_COVERAGE:-verilator_coverage}
lcov_rc=(--rc branch_coverage=1)
errors=()

for tool in "$verilator_coverage" lcov; do
  if ! command -v "$tool" > /dev/null; then
    echo "ERROR $tool is not installed"
    echo "coverage check failed"
    exit 1
  fi
done
if [ ! -s "$merged" ]; then
  echo "ERROR no coverage data at $merged"
  echo "coverage check failed"
  exit 1
fi

# line and branch figures of the RTL
# the testbench, models and checkers carry only cover points, which must not count as lines
"$verilator_coverage" --write-info "$out/merged.info" "$merged" || errors+=("verilator_coverage --write-info failed")
lcov "${lcov_rc[@]}" -q --ignore-errors unused --remove "$out/merged.info" 'dv/*' '*/dv/*' '*_chk.sv' \
  -o "$out/rtl.info" > "$out/lcov.log" 2>&1 || errors+=("lcov --remove failed, see $out/lcov.log")
lcov "${lcov_rc[@]}" -q --list "$out/rtl.info" 2>> "$out/lcov.log" |
  sed '/^Message summary:/,$d' > "$out/files.txt"
lcov "${lcov_rc[@]}" --summary "$out/rtl.info" > "$out/lcov_summary.txt" 2>&1

{
  echo "Line and branch coverage of the RTL"
  echo
  cat "$out/files.txt"
  echo
  grep -E '^ *(lines|branches)\.*:' "$out/lcov_summary.txt"
} > "$out/summary.txt"

for kind in lines branches; do
  figure=$(sed -n "s/^ *$kind\.*: \([0-9.]*\)% ([0-9]* of [0-9]* [a-z]*)\$/\1/p" "$out/lcov_summary.txt")
  if [ -z "$figure" ]; then
    errors+=("no $kind figure in the output of lcov --summary")
  elif awk -v figure="$figure" -v min="$min" 'BEGIN { exit !(figure < min) }'; then
    errors+=("$kind coverage $figure% is under $min%")
  fi
done

# cover points, with their counts as verilator_coverage annotates them
rm -rf "$out/annotate"
"$verilator_coverage" --annotate "$out/annotate" --annotate-all --annotate-min 1 \
  --annotate-points "$merged" > "$out/annotate.log" 2>&1 ||
  errors+=("verilator_coverage --annotate failed, see $out/annotate.log")
grep -rh 'point: type=user ' "$out/annotate" |
  sed -n 's/^[-+]\([0-9]*\) *point: type=user comment=\([A-Za-z0-9_]*\) hier=\(.*\)$/\1 \2 \3/p' |
  sort -k2,2 -k3,3 > "$out/cover_points.txt"

# points that no test reaches yet are listed in the document with the reason
sed -n '/^Points not hit$/,/^Results$/p' doc/coverage.rst |
  sed -n 's/^   \* - ``\(c_[a-z0-9_]*\)``$/\1/p' | sort -u > "$out/not_hit.txt"

{
  echo
  echo "Cover points (hits, point, instance)"
  awk '{ printf "  %8d  %-28s %s\n", $1, $2, $3 }' "$out/cover_points.txt"
} >> "$out/summary.txt"

if [ ! -s "$out/cover_points.txt" ]; then
  errors+=("no cover points in the annotated sources")
fi
while read -r point hits; do
  listed=no
  grep -qx "$point" "$out/not_hit.txt" && listed=yes
  if [ "$hits" -eq 0 ] && [ $listed = no ]; then
    errors+=("cover point $point was never hit")
  elif [ "$hits" -gt 0 ] && [ $listed = yes ]; then
    errors+=("cover point $point is listed as not hit in doc/coverage.rst but was hit $hits times")
  fi
done < <(awk '{ hits[$2] += $1 } END { for (p in hits) print p, hits[p] }' "$out/cover_points.txt" | sort)
while read -r point; do
  grep -q " $point " "$out/cover_points.txt" ||
    errors+=("doc/coverage.rst lists $point, which is not declared")
done < "$out/not_hit.txt"

{
  echo
  for error in "${errors[@]}"; do echo "ERROR $error"; done
  if [ ${#errors[@]} -eq 0 ]; then echo "coverage check passed"; else echo "coverage check failed"; fi
} >> "$out/summary.txt"
cat "$out/summary.txt"
echo "annotated sources in $out/annotate"
[ ${#errors[@]} -eq 0 ]
