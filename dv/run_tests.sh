#!/usr/bin/env bash
# Regression runner
set -euo pipefail

root=$(cd "${ROOT:-$(dirname "$0")/..}" && pwd)
list=${TEST_LIST:-$root/dv/tests.list}
out=${TEST_OUT:-$root/build/test}
jobs=${JOBS:-$(nproc)}
limit=${TEST_TIMEOUT:-600}
: "${SIM_RUN:?SIM_RUN is not set; run the tests through make}"
: "${SIM_FAIL_RE:?SIM_FAIL_RE is not set; run the tests through make}"
build_cmd=${SIM_BUILD:-}
fail_re="TEST FAILED|$SIM_FAIL_RE"

fill() {
  local text=$1 top=$2 seed=$3 dut=$4 dir=$5
  text=${text//@FILELIST@/$root/dv/$top.f}
  text=${text//@TOP@/$top}
  text=${text//@SEED@/$seed}
  text=${text//@DUT@/$dut}
  text=${text//@DIR@/$dir}
  text=${text//@BUILD@/$out/$top.build}
  printf '%s' "$text"
}

selected() {
  local top=$1 test=$2 pattern
  [[ ${#patterns[@]} -eq 0 ]] && return 0
  for pattern in "${patterns[@]}"; do
    [[ $pattern == *:* ]] || pattern="$pattern:*"
    # shellcheck disable=SC2053
    [[ "$top:$test" == $pattern ]] && return 0
  done
  return 1
}

# Read the test list
patterns=("$@")
[[ -f $list ]] || { echo "error: no test list at $list" >&2; exit 1; }
tops=() names=() seeds=() knowns=() duts=()
while read -r line; do
  line=${line%%#*}
  read -ra words <<< "$line"
  [[ ${#words[@]} -eq 0 ]] && continue
  if [[ ${#words[@]} -lt 3 || ! ${words[2]} =~ ^[0-9]+$ ]]; then
    echo "error: cannot read test list line: $line" >&2
    exit 1
  fi
  selected "${words[0]}" "${words[1]}" || continue
  known=no
  dut=avc_${words[0]#tb_}
  [[ ${words[0]} == tb ]] && dut=avc_vcu
  for word in "${words[@]:3}"; do
    if [[ $word == known ]]; then known=yes
    else dut=$word; fi
  done
  tops+=("${words[0]}") names+=("${words[1]}") seeds+=("${words[2]}")
  knowns+=("$known") duts+=("$dut")
done < "$list"

count=${#tops[@]}
if [[ $count -eq 0 ]]; then
  echo "error: no test selected from $list" >&2
  echo "0 passed, 0 failed"
  exit 1
fi
mkdir -p "$out"
out=$(cd "$out" && pwd)

build_one() {
  local top=$1 dir=$out/$1.build
  mkdir -p "$dir"
  rm -f "$dir/built"
  if [[ ! -f $root/dv/$top.f ]]; then
    echo "no file list dv/$top.f" > "$dir/build.log"
  elif [[ -z $build_cmd ]] \
      || (cd "$dir" && eval "$(fill "$build_cmd" "$top" 0 none "$dir")") > "$dir/build.log" 2>&1 < /dev/null; then
    touch "$dir/built"
    return
  fi
  echo "BUILD $top failed, see $dir/build.log"
  tail -n 20 "$dir/build.log"
}

# Build each top once
declare -A top_state
all_tops=$(printf '%s\n' "${tops[@]}" | sort -u)
for top in $all_tops; do
  echo "build $top"
  build_one "$top" &
done
wait
for top in $all_tops; do
  top_state[$top]=build
  [[ -f $out/$top.build/built ]] && top_state[$top]=ok
done

run_one() {
  local top=$1 test=$2 seed=$3 dut=$4 known=$5
  local dir=$out/${top}_${test}_$seed verdict rc start
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$SECONDS

  # Classify the run
  if [[ ${top_state[$top]} != ok ]]; then
    verdict=BUILD
    echo "build of $top failed" > "$dir/sim.log"
  elif ! grep -rqsE --include="*.sv" "^[[:space:]]*module[[:space:]]+$dut\\b" "$root/rtl" "$root/dv"; then
    verdict=FAIL
    echo "random start state needs module $dut, which no source declares" > "$dir/sim.log"
  else
    rc=0
    (cd "$dir" && eval "timeout -k 10 $limit $(fill "$SIM_RUN" "$top" "$seed" "$dut" "$dir") +TEST=$test") \
      > "$dir/sim.log" 2>&1 < /dev/null || rc=$?
    if [[ $rc -eq 124 || $rc -eq 137 ]]; then
      verdict=TIMEOUT
    elif [[ $rc -gt 128 ]]; then
      verdict=CRASH
    elif [[ $rc -eq 0 ]] && grep -qE '^[[:space:]]*TEST PASSED[[:space:]]*$' "$dir/sim.log" \
        && ! grep -qE "$fail_re" "$dir/sim.log"; then
      verdict=PASS
    elif grep -qE "$fail_re" "$dir/sim.log"; then
      verdict=FAIL
    else
      # A run that ends without a check's verdict, such as a simulator usage error, is no failure
      # of the design and must not count as a killed mutant
      verdict=CRASH
    fi
  fi
  if [[ $known == yes ]]; then
    echo "$verdict known" > "$dir/result"
  else
    echo "$verdict" > "$dir/result"
  fi

  # Report progress
  local shown=$verdict
  [[ $known == yes ]] && shown="KNOWN $verdict"
  printf '%-13s %s %s seed %s (%d s)\n' "$shown" "$top" "$test" "$seed" $((SECONDS - start))
}

# Run the tests in parallel
echo "running $count tests on $jobs jobs"
running=0
for ((i = 0; i < count; i++)); do
  if [[ -n ${STOP_ON_FAIL:-} ]] && grep -qsx FAIL "$out"/*/result; then
    echo "stopping at the first failure"
    break
  fi
  rm -f "$out/${tops[i]}_${names[i]}_${seeds[i]}/result"
  run_one "${tops[i]}" "${names[i]}" "${seeds[i]}" "${duts[i]}" "${knowns[i]}" &
  running=$((running + 1))
  if [[ $running -ge $jobs ]]; then
    wait -n || true
    running=$((running - 1))
  fi
done
wait

# Summarize
passed=0 failed=0 skipped=0 known_failing=0 known_passing=0
for ((i = 0; i < count; i++)); do
  dir=$out/${tops[i]}_${names[i]}_${seeds[i]}
  verdict=$(cut -d ' ' -f 1 "$dir/result" 2> /dev/null || echo SKIP)
  if [[ $verdict == SKIP ]]; then
    skipped=$((skipped + 1))
  elif [[ ${knowns[i]} == yes ]]; then
    if [[ $verdict == PASS ]]; then
      known_passing=$((known_passing + 1))
      echo "known issue now passes: ${tops[i]} ${names[i]} ${seeds[i]}"
    else
      known_failing=$((known_failing + 1))
    fi
  elif [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "--- $verdict ${tops[i]} ${names[i]} ${seeds[i]}: $dir/sim.log"
    grep -m 10 -E "$fail_re" "$dir/sim.log" || tail -n 5 "$dir/sim.log"
  fi
done
if [[ $((known_failing + known_passing)) -gt 0 ]]; then
  echo "known issues: $known_failing failing, $known_passing passing"
fi
if [[ $skipped -gt 0 ]]; then
  echo "$passed passed, $failed failed, $skipped skipped"
else
  echo "$passed passed, $failed failed"
fi
[[ $failed -eq 0 && $skipped -eq 0 ]]
