#!/usr/bin/env bash
# Build each testbench once, run the listed tests in parallel and count the results
set -u
lists=("${@:-dv/lists/*.txt}")
build=${BUILD:-build}
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
known=dv/known_failures.txt
mkdir -p "$build/logs" "$build/results" "$build/times"

# Strip blanks from both ends of a value into the named variable, without a subprocess, because
# process starts are slow on a loaded machine
trim() {
  local -n trimmed=$1
  trimmed=$2
  trimmed=${trimmed#"${trimmed%%[![:space:]]*}"}
  trimmed=${trimmed%"${trimmed##*[![:space:]]}"}
}

# Run one test and leave PASS or FAIL in its result file
run_one() {
  local name=$1 bench=$2 args=$3 check=$4
  local log="$build/logs/$name.log" outdir="$build/out/$name" start result=FAIL
  mkdir -p "$outdir"
  start=$EPOCHSECONDS
  echo "run   $name"
  if [[ -x "$build/$bench/V$bench" ]] \
     && timeout 1800 "$build/$bench/V$bench" +verilator+seed+"$seed" \
          +verilator+rand+reset+2 +outdir="$outdir" $args > "$log" 2>&1 \
     && grep -q "TEST PASSED" "$log" && ! grep -q -e "TEST FAILED" -e "%Error" "$log"; then
    result=PASS
    if [[ -n "$check" ]] && ! (export OUTDIR="$outdir"; eval "$check") >> "$log" 2>&1; then
      result=FAIL
    fi
  fi
  echo "$result" > "$build/results/$name"
  echo "$((EPOCHSECONDS - start))" > "$build/times/$name"
  echo "done  $name $result $((EPOCHSECONDS - start)) s"
}

# Build one testbench, leaving no binary if the build fails
build_one() {
  local bench=$1
  echo "build $bench"
  if ! make -s BUILD="$build" JOBS=2 tb TB="$bench" > "$build/logs/build_$bench.log" 2>&1; then
    echo "build of $bench failed"
    tail -20 "$build/logs/build_$bench.log"
    rm -f "$build/$bench/V$bench"
  fi
}

# Read the lists
names=()
declare -A bench_of args_of check_of benches
while IFS='|' read -r name bench args check; do
  trim name "$name"
  [[ -z "$name" || "$name" == \#* ]] && continue
  names+=("$name")
  trim "bench_of[$name]" "$bench"
  trim "args_of[$name]" "$args"
  trim "check_of[$name]" "${check:-}"
  benches[${bench_of[$name]}]=1
done < <(cat ${lists[@]})

# Guess a test's length in seconds from its last run in this folder, else from its testbench and
# simulated seconds. The whole-path testbenches run for minutes and the unit tests for seconds.
estimate() {
  local name=$1 bench=$2 args=$3 seconds=
  if [[ -s "$build/times/$name" ]]; then
    read -r length < "$build/times/$name"
    return
  fi
  [[ $args =~ \+seconds=([0-9]+) ]] && seconds=${BASH_REMATCH[1]}
  case $bench in
    tb_top) length=300 ;;
    tb_signal_path) length=$((25 * ${seconds:-12})) ;;
    tb_signal_model) length=$((2 * ${seconds:-1} + 5)) ;;
    *) length=5 ;;
  esac
}

# Order every build and test by length, a build just ahead of its longest test
declare -A build_key
jobs_list=()
for name in "${names[@]}"; do
  estimate "$name" "${bench_of[$name]}" "${args_of[$name]}"
  jobs_list+=("$length test $name")
  bench=${bench_of[$name]}
  (( ${build_key[$bench]:-0} > length )) || build_key[$bench]=$((length + 1))
done
for bench in "${!build_key[@]}"; do
  jobs_list+=("${build_key[$bench]} build $bench")
done
mapfile -t queue < <(printf '%s\n' "${jobs_list[@]}" | sort -s -k1,1nr | cut -d' ' -f2-)

# Start the longest job that can run whenever a core is free, so the tests of one testbench start
# while the others still build. A build takes two cores.
rm -f "$build"/results/*
declare -A built slots_of bench_of_pid
free=$jobs
running=0
build_slots=$(( jobs > 1 ? 2 : 1 ))
while (( ${#queue[@]} > 0 || running > 0 )); do
  waiting=()
  for job in "${queue[@]}"; do
    kind=${job%% *}
    item=${job#* }
    if (( free < 1 )); then
      waiting+=("$job")
    elif [[ $kind == build ]]; then
      build_one "$item" &
      slots_of[$!]=$build_slots
      bench_of_pid[$!]=$item
      free=$((free - build_slots))
      running=$((running + 1))
    elif [[ -n "${built[${bench_of[$item]}]:-}" ]]; then
      run_one "$item" "${bench_of[$item]}" "${args_of[$item]}" "${check_of[$item]}" &
      slots_of[$!]=1
      free=$((free - 1))
      running=$((running + 1))
    else
      waiting+=("$job")
    fi
  done
  queue=("${waiting[@]}")
  (( running > 0 )) || break
  finished=
  wait -n -p finished
  [[ -n $finished ]] || continue
  free=$((free + ${slots_of[$finished]}))
  running=$((running - 1))
  [[ -n "${bench_of_pid[$finished]:-}" ]] && built[${bench_of_pid[$finished]}]=1
done
wait

# Count in list order
passed=0
failed=0
known_failed=0
for name in "${names[@]}"; do
  result=FAIL
  [[ -f "$build/results/$name" ]] && read -r result < "$build/results/$name"
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    echo "PASS  $name"
  elif [[ -f $known ]] && grep -qx "$name" "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name (listed in the known issues)"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (log $build/logs/$name.log)"
    tail -15 "$build/logs/$name.log" 2>/dev/null
  fi
done

echo "known failures: $known_failed"
echo "wall time $SECONDS s"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
