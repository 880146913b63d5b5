#!/usr/bin/env bash
set -u

tests=${TEST_OUT:-build/test}
out=${COVERAGE_OUT:-build/coverage}
limit=${COVERAGE_LIMIT:-90}
benches=${COVERAGE_BENCHES:-top ring history classifier supervision lookup counters egress}
known_list=${KNOWN_LIST:-dv/tests/known_issues.list}
python=${PYTHON:-/usr/bin/python3}
rm -rf "$out"
mkdir -p "$out"

# DATA FILES
# Every listed test of a covered bench must have left data from the bench binary now in place, so
# that a test which crashed, timed out or ran on an older build is noticed. A known issue adds
# its data when it has some.
declare -A known=()
while read -r bench test seed _; do
  [ -n "${seed:-}" ] && known["$bench $test $seed"]=1
done < <(sed -e 's/#.*//' "$known_list" 2>/dev/null)
data=()
missing=0
for list in dv/tests/*.list; do
  while read -r bench test seed _; do
    [ -z "${seed:-}" ] && continue
    [[ " $benches " == *" $bench "* ]] || continue
    file=$tests/${bench}_${test}_${seed}/coverage.dat
    if [ -s "$file" ] && [ "$file" -nt "$tests/sim/$bench/crs_sim" ]; then
      data+=("$file")
    elif [ -z "${known["$bench $test $seed"]:-}" ]; then
      echo "FAIL no coverage data from $bench $test $seed in $file"
      missing=$((missing + 1))
    fi
  done < <(sed -e 's/#.*//' "$list")
done
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL no coverage data in $tests, run make test first"
  exit 1
fi
mapfile -t data < <(printf '%s\n' "${data[@]}" | sort -u)
for bench in $benches; do
  if ! grep -q -a 'v_line' "$(printf '%s\n' "${data[@]}" | grep -m 1 "/${bench}_")" 2>/dev/null; then
    echo "FAIL bench $bench left no line coverage, so it was built without coverage"
    missing=$((missing + 1))
  fi
done

# MERGE
if ! verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$out/coverage.info" "$out/merged.dat" >>"$out/merge.log" 2>&1; then
  echo "FAIL verilator_coverage, see $out/merge.log"
  exit 1
fi
echo "merged ${#data[@]} data files from the benches $benches"

# REPORT
mapfile -t sources < <(grep -h '^rtl/' rtl/crs_redbox.f rtl/sim_models.f)
"$python" dv/scripts/coverage_report.py --data "$out/merged.dat" --info "$out/coverage.info" \
  --exclusions dv/tests/coverage_exclusions.txt --plan doc/test_plan.rst --limit "$limit" \
  --sources "${sources[@]}" | tee "$out/summary.txt"
report_ok=${PIPESTATUS[0]}

[ "$missing" -eq 0 ] && [ "$report_ok" -eq 0 ]
