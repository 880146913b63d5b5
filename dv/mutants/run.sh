#!/usr/bin/env bash
set -u

table=dv/mutants/mutants.tsv
planted=dv/mutants/planted.tsv
units=dv/mutants/units.tsv
jobs=${MUTANT_JOBS:-2}
root=$PWD
export root table planted
mkdir -p build/mutants

row_of() {
  awk -F '\t' -v id="$1" '$1 == id' "$table" "$planted"
}

# ONE MUTANT
# Builds a copy of rtl/ with one line changed and runs the row's test against it. The result
# file holds KILLED, SURVIVED or ERROR and a reason.
run_one() {
  local id=$1 file line unit class old new test status
  IFS=$'\t' read -r _ file line unit class old new test status <<<"$(row_of "$id")"
  local dir=build/mutants/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  ln -s "$root/dv" "$dir/dv"

  # APPLY
  if ! dv/mutants/apply.sh "$file" "$line" "$old" "$new" >"$dir/$file.new"; then
    echo "ERROR line gone from $file, the row must leave the table" >"$dir/result"
    return
  fi
  mv "$dir/$file.new" "$dir/$file"
  diff "$file" "$dir/$file" >"$dir/mutant.diff"

  # BUILD AND RUN
  # Warnings are not fatal here, since a fault often leaves a width or range warning behind. The
  # C++ is compiled without optimization, which builds four times faster and costs little on one
  # short test.
  echo "$test" >"$dir/test.list"
  (cd "$dir" && TEST_OUT=test KNOWN_LIST=none SIM_EXTRA_FLAGS="-Wno-fatal -CFLAGS -O0" \
    "$root/dv/scripts/run_tests.sh" test.list) >"$dir/run.log" 2>&1
  local bench name seed result
  read -r bench name seed <<<"$test"
  result=$(cat "$dir/test/${bench}_${name}_${seed}/result" 2>/dev/null || echo "BUILD no result")
  case ${result%% *} in
    PASS) echo "SURVIVED test passed" >"$dir/result" ;;
    FAIL) echo "KILLED ${result#* }" >"$dir/result" ;;
    TIMEOUT) echo "SURVIVED wall-clock time-out" >"$dir/result" ;;
    *) echo "ERROR does not build, see $dir/test/sim/$bench/build.log" >"$dir/result" ;;
  esac
}

if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  exit 0
fi

if [ ! -f "$table" ]; then
  echo "FAIL $table is missing, the lines have not been drawn"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ ! -f "$planted" ]; then
  echo "FAIL $planted is missing"
  echo "0 passed, 1 failed"
  exit 1
fi

# ENABLED UNITS
declare -A enabled=()
if [ -f "$units" ]; then
  while IFS=$'\t' read -r unit pass; do
    [ "$pass" = yes ] && enabled[$unit]=1
  done < <(grep -v -e '^#' -e '^unit' "$units")
fi

# SELECTION
passed=0
failed=0
waiting=0
open=0
declare -a ids=()
declare -A note=()
while IFS=$'\t' read -r id file line unit class old new test status; do
  if [ -z "${enabled[$unit]:-}" ]; then
    waiting=$((waiting + 1))
  elif [[ "$status" == equivalent* ]]; then
    # The proof runs every time, so an equivalence that no longer holds fails here.
    if dv/mutants/equivalent.sh "$id" >"build/mutants/eqy_$id.log" 2>&1; then
      echo "EQUIVALENT $id $file:$line: ${status#equivalent}"
      passed=$((passed + 1))
    else
      echo "FAIL $id $file:$line: equivalence proof failed, see build/mutants/eqy_$id.log"
      failed=$((failed + 1))
    fi
  elif ! [[ "$test" =~ ^[a-z0-9_]+\ [A-Za-z0-9_]+\ [1-9][0-9]*$ ]]; then
    echo "FAIL $id $file:$line: no test named for it"
    failed=$((failed + 1))
  else
    ids+=("$id")
    note[$id]=$status
  fi
done < <(grep -h -v -e '^#' -e '^id' "$table" "$planted")

# RUN
if [ ${#ids[@]} -gt 0 ]; then
  printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -n 1 "$0" --one
fi

# REPORT
for id in "${ids[@]}"; do
  result=$(cat "build/mutants/$id/result" 2>/dev/null || echo "ERROR no result")
  IFS=$'\t' read -r _ file line _ _ _ _ test _ <<<"$(row_of "$id")"
  case ${result%% *} in
    KILLED)
      passed=$((passed + 1))
      echo "KILLED $id $file:$line by $test: ${result#* }"
      ;;
    SURVIVED)
      if [[ "${note[$id]}" == waived* ]]; then
        passed=$((passed + 1))
        echo "WAIVED $id $file:$line ${note[$id]#waived}"
      elif [[ "${note[$id]}" == open* ]]; then
        # A survivor still without a test or a proof is a known issue, listed in the README.
        open=$((open + 1))
        echo "OPEN $id $file:$line against $test:${note[$id]#open}"
      else
        failed=$((failed + 1))
        echo "SURVIVED $id $file:$line against $test: ${result#* }"
      fi
      ;;
    *)
      failed=$((failed + 1))
      echo "ERROR $id $file:$line: ${result#* }"
      ;;
  esac
done

echo "mutants waiting for their unit's own tests: $waiting"
echo "surviving mutants listed as known issues: $open"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
