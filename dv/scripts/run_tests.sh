#!/usr/bin/env bash
set -u

# BENCHES
# name      file list            top module
benches='
top         dv/tb.f              crs_tb
history     dv/unit/history.f    crs_history_tb
classifier  dv/unit/classifier.f crs_classifier_tb
supervision dv/unit/supervision.f crs_sup_tb
lookup      dv/unit/lookup.f     crs_lookup_tb
egress      dv/unit/egress.f     crs_egress_tb
counters    dv/unit/counters.f   crs_counters_tb
ring        dv/tb_ring.f         crs_tb_ring
'

out=${TEST_OUT:-build/test}
test_jobs=${TEST_JOBS:-4}
build_jobs=${BUILD_JOBS:-2}
test_timeout=${TEST_TIMEOUT:-900}
python=${PYTHON:-/usr/bin/python3}
known_list=${KNOWN_LIST:-dv/tests/known_issues.list}
extra_flags=${SIM_EXTRA_FLAGS:-}
coverage_flags=${COVERAGE_FLAGS:-}
export out test_timeout python

bench_field() {
  awk -v name="$1" -v col="$2" '$1 == name { print $col }' <<<"$benches"
}

# ONE TEST
# Runs one test and leaves a result file in its own folder: a status word and a reason.
run_one() {
  local bench=$1 test=$2 seed=$3
  local dir=$out/${bench}_${test}_${seed}
  local bin=$out/sim/$bench/crs_sim
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ ! -x "$bin" ]; then
    echo "BUILD bench $bench did not build, see $out/sim/$bench/build.log" >"$dir/result"
    return
  fi

  local start=$SECONDS rc
  timeout -k 10 "$test_timeout" "$bin" +verilator+quiet +verilator+rand+reset+2 \
    "+verilator+coverage+file+$dir/coverage.dat" \
    "+verilator+seed+$seed" "+test=$test" "+seed=$seed" "+outdir=$dir" \
    >"$dir/sim.log" 2>&1 </dev/null
  rc=$?
  local took=$((SECONDS - start))

  # Verilator prints its own $finish note after the test's last line.
  local last
  last=$(grep -v -E '^- .*: Verilog \$finish$' "$dir/sim.log" | sed -e 's/[[:space:]]*$//' -e '/^$/d' | tail -n 1)

  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    echo "TIMEOUT no end after ${test_timeout} s" >"$dir/result"
  elif [ "$rc" -ne 0 ]; then
    echo "FAIL exit code $rc after ${took} s" >"$dir/result"
  elif [ "$last" != "TEST PASSED $test" ]; then
    echo "FAIL last line is not 'TEST PASSED $test'" >"$dir/result"
  elif compgen -G "$dir/*.pcap" >/dev/null; then
    if "$python" dv/scripts/check_pcap.py "$dir" >"$dir/pcap.log" 2>&1 </dev/null; then
      echo "PASS ${took} s, pcaps checked" >"$dir/result"
    else
      echo "FAIL pcap check, see $dir/pcap.log" >"$dir/result"
    fi
  else
    echo "PASS ${took} s" >"$dir/result"
  fi
}

if [ "${1:-}" = "--one" ]; then
  run_one "$2" "$3" "$4"
  exit 0
fi

lists=("$@")
if [ ${#lists[@]} -eq 0 ]; then
  for list in dv/tests/*.list; do
    [ "$list" = "$known_list" ] || lists+=("$list")
  done
fi

# TEST LISTS
# Every line is "<bench> <test> <seed>", and a known issue adds its reason. Seed 0 is refused,
# because Verilator then picks a seed of its own.
declare -A reason=()
declare -a keys=()
declare -a bad_lines=()
add_key() {
  local key="$1 $2 $3"
  for have in "${keys[@]}"; do
    [ "$have" = "$key" ] && return
  done
  keys+=("$key")
}
parse_list() {
  local list=$1 known=$2 number=0 bench test seed rest
  while IFS= read -r line || [ -n "$line" ]; do
    number=$((number + 1))
    line=${line%%#*}
    [ -z "${line//[[:space:]]/}" ] && continue
    read -r bench test seed rest <<<"$line"
    if [ -z "$(bench_field "$bench" 2)" ] || [ -z "${test:-}" ] ||
      ! [[ "${seed:-}" =~ ^[1-9][0-9]*$ ]] || { [ "$known" = 0 ] && [ -n "$rest" ]; } ||
      { [ "$known" = 1 ] && [ -z "$rest" ]; }; then
      bad_lines+=("$list:$number: $line")
      continue
    fi
    add_key "$bench" "$test" "$seed"
    [ "$known" = 1 ] && reason["$bench $test $seed"]=$rest
  done <"$list"
}
for list in "${lists[@]}"; do
  if [ -f "$list" ]; then
    parse_list "$list" 0
  else
    bad_lines+=("$list: no such list")
  fi
done
[ -f "$known_list" ] && parse_list "$known_list" 1

# BUILD
mkdir -p "$out/sim"
checkers=()
for checker in dv/checkers/*.sv; do
  [ -f "$checker" ] && checkers+=("$checker")
done
build_bench() {
  local bench=$1 dir=$out/sim/$1
  local list top
  list=$(bench_field "$bench" 2)
  top=$(bench_field "$bench" 3)
  rm -f "$dir/crs_sim"
  mkdir -p "$dir"
  if [ ! -f "$list" ]; then
    echo "missing file list $list" >"$dir/build.log"
    return
  fi
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -j "$build_jobs" --x-assign unique --x-initial unique \
    -Irtl -f rtl/crs_redbox.f -f rtl/sim_models.f -f "$list" "${checkers[@]}" rtl/lint_waivers.vlt \
    $coverage_flags $extra_flags --top-module "$top" --Mdir "$dir/obj" -o ../crs_sim >"$dir/build.log" 2>&1 </dev/null
}
used_benches=$(for key in "${keys[@]}"; do echo "${key%% *}"; done | sort -u)
for bench in $used_benches; do
  build_bench "$bench" &
done
wait
for bench in $used_benches; do
  if [ -x "$out/sim/$bench/crs_sim" ]; then
    echo "built $bench"
  else
    echo "BUILD FAILED $bench, see $out/sim/$bench/build.log"
    tail -n 20 "$out/sim/$bench/build.log" | sed 's/^/  /'
  fi
done

# RUN
if [ ${#keys[@]} -gt 0 ]; then
  printf '%s\n' "${keys[@]}" | xargs -P "$test_jobs" -n 3 "$0" --one
fi

# REPORT
passed=0
failed=0
known_run=0
known_passed=0
for line in "${bad_lines[@]}"; do
  echo "FAIL unparsed line $line"
  failed=$((failed + 1))
done
if [ ${#keys[@]} -eq 0 ] && [ ${#bad_lines[@]} -eq 0 ]; then
  echo "FAIL no test is listed"
  failed=$((failed + 1))
fi
for key in "${keys[@]}"; do
  read -r bench test seed <<<"$key"
  dir=$out/${bench}_${test}_${seed}
  result=$(cat "$dir/result" 2>/dev/null || echo "FAIL no result")
  status=${result%% *}
  if [ -n "${reason[$key]:-}" ]; then
    known_run=$((known_run + 1))
    [ "$status" = PASS ] && known_passed=$((known_passed + 1))
    echo "KNOWN $status $key: ${result#* } (${reason[$key]})"
  elif [ "$status" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $key: ${result#* }"
  elif [ "$status" = BUILD ]; then
    failed=$((failed + 1))
    echo "BUILD $key: ${result#* }"
  else
    failed=$((failed + 1))
    echo "$status $key: ${result#* }, log $dir/sim.log"
  fi
done

echo "known issues: $known_run run, $known_passed of them now pass"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
