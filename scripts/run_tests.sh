#!/usr/bin/env bash
# Test runner
set -u
lists=("$@")
(( ${#lists[@]} > 0 )) || lists=(dv/lists/*.txt)
build=${BUILD:-build}
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
coverage=${COVERAGE:-0}
# Allow an hour of wall time per test: the longest top-level tests need about 1,500 CPU seconds with
# coverage, and a shared machine stretches that
limit=${TIMEOUT:-3600}
known=dv/known_failures.txt
mkdir -p "$build/logs" "$build/results" "$build/times" "$build/cpu"

# Strip blanks from both ends of a value into the named variable, without a subprocess, because
# process starts are slow on a loaded machine
trim() {
  local -n trimmed=$1
  trimmed=$2
  trimmed=${trimmed#"${trimmed%%[![:space:]]*}"}
  trimmed=${trimmed%"${trimmed##*[![:space:]]}"}
}

# Add user and system seconds from a TIMEFORMAT='%U %S' file
cpu_seconds() {
  awk '{ total += $1 + $2 } END { printf "%.0f", total }' "$1" 2> /dev/null || echo 0
}

# Run one test and leave PASS, FAIL or TIMEOUT in its result file
run_one() {
  local name=$1 bench=$2 args=$3 check=$4
  local log="$build/logs/$name.log" outdir="$build/out/$name" start result=FAIL status cpu
  local coverage_args=()
  rm -rf "$outdir"
  mkdir -p "$outdir"
  (( coverage )) && coverage_args=(+verilator+coverage+file+"$outdir/coverage.dat")
  start=$EPOCHSECONDS
  echo "run   $name"
  if [[ -x "$build/$bench/V$bench" ]]; then
    # Time the simulator alone; the shell keyword needs no package
    TIMEFORMAT='%U %S'
    { time timeout "$limit" "$build/$bench/V$bench" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 "${coverage_args[@]}" \
        +outdir="$outdir" $args > "$log" 2>&1; } 2> "$build/cpu/$name"
    status=$?
    if (( status == 124 )); then
      result=TIMEOUT
      echo "wall-clock limit of $limit s reached" >> "$log"
    elif (( status == 0 )) && grep -q "TEST PASSED" "$log" \
         && ! grep -q -e "TEST FAILED" -e "%Error" "$log"; then
      result=PASS
      if [[ -n "$check" ]] && ! (export OUTDIR="$outdir"; eval "$check") >> "$log" 2>&1; then
        result=FAIL
      fi
    fi
  else
    result=NOBUILD
    echo "no binary for $bench" > "$log"
  fi
  cpu=$(cpu_seconds "$build/cpu/$name")
  echo "$result" > "$build/results/$name"
  echo "$cpu" > "$build/times/$name"
  echo "done  $name $result $((EPOCHSECONDS - start)) s, cpu $cpu s"
}

# Build one testbench, leaving no binary if the build fails
build_one() {
  local bench=$1 start=$EPOCHSECONDS
  echo "build $bench"
  TIMEFORMAT='%U %S'
  { time make -s BUILD="$build" JOBS=2 COVERAGE="$coverage" tb TB="$bench" \
      > "$build/logs/build_$bench.log" 2>&1; } 2> "$build/cpu/build_$bench"
  if (( $? != 0 )); then
    echo "build of $bench failed"
    tail -20 "$build/logs/build_$bench.log"
    rm -f "$build/$bench/V$bench"
  fi
  echo "built $bench $((EPOCHSECONDS - start)) s, cpu $(cpu_seconds "$build/cpu/build_$bench") s"
}

# Read the lists
names=()
declare -A bench_of args_of check_of
for list in "${lists[@]}"; do
  if [[ ! -f $list ]]; then
    echo "missing list $list"
    exit 1
  fi
done
while IFS='|' read -r name bench args check; do
  trim name "$name"
  [[ -z "$name" || "$name" == \#* ]] && continue
  if [[ -n "${bench_of[$name]:-}" ]]; then
    echo "test $name is listed twice"
    exit 1
  fi
  names+=("$name")
  trim "bench_of[$name]" "$bench"
  trim "args_of[$name]" "$args"
  trim "check_of[$name]" "${check:-}"
done < <(cat "${lists[@]}")
echo "${#names[@]} tests from ${#lists[@]} lists, $jobs jobs"

# Guess a test's CPU seconds from its last run in this folder, else from its testbench and
# simulated seconds
estimate() {
  local name=$1 bench=$2 args=$3 seconds=
  if [[ -s "$build/times/$name" ]]; then
    read -r length < "$build/times/$name"
    return
  fi
  [[ $args =~ \+seconds=([0-9]+) ]] && seconds=${BASH_REMATCH[1]}
  case $bench in
    tb_top) length=150 ;;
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
# while the others still build. A build takes two cores and happens once per run.
for name in "${names[@]}"; do
  rm -f "$build/results/$name"
done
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
test_cpu=0
build_cpu=0
for name in "${names[@]}"; do
  result=FAIL
  [[ -f "$build/results/$name" ]] && read -r result < "$build/results/$name"
  [[ -s "$build/times/$name" ]] && test_cpu=$((test_cpu + $(< "$build/times/$name")))
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    echo "PASS  $name"
  elif [[ -f $known ]] && grep -qx "$name" "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name $result (listed in the known issues)"
  else
    failed=$((failed + 1))
    echo "FAIL  $name $result (log $build/logs/$name.log)"
    tail -15 "$build/logs/$name.log" 2>/dev/null
  fi
done

# Report the CPU seconds of every build and the ten longest tests
echo
echo "builds, CPU seconds:"
for bench in $(printf '%s\n' "${!build_key[@]}" | sort); do
  cpu=$(cpu_seconds "$build/cpu/build_$bench")
  build_cpu=$((build_cpu + cpu))
  printf '  %-22s %6d\n' "$bench" "$cpu"
done
echo "longest tests, CPU seconds:"
for name in "${names[@]}"; do
  [[ -s "$build/times/$name" ]] && echo "$(< "$build/times/$name") $name"
done | sort -nr | head -10 | while read -r cpu name; do
  printf '  %-40s %6d\n' "$name" "$cpu"
done

# Mark the coverage data for make coverage
if (( coverage )); then
  printf '%s\n' "${lists[@]}" > "$build/coverage_run"
fi

echo "known failures: $known_failed"
echo "cpu time: tests $test_cpu s, builds $build_cpu s, sum $((test_cpu + build_cpu)) s"
echo "wall time $SECONDS s"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
