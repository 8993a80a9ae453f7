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
    elif (( status != 0 )); then
      echo "RUN FAILED: simulator exit status $status" >> "$log"
    elif ! grep -q -e "TEST PASSED" -e "TEST FAILED" "$log"; then
      echo "RUN FAILED: simulator ended without TEST PASSED or TEST FAILED" >> "$log"
    else
      grep -q "TEST PASSED" "$log" && ! grep -q -e "TEST FAILED" -e "%Error" "$log" && result=PASS

      # Run the post-check after a failed simulation too, so that a known failure must still
      # match its model
      if [[ -n "$check" ]] && ! (export OUTDIR="$outdir" LOG="$log"; eval "$check") >> "$log" 2>&1; then
        echo "CHECK FAILED: post-check of $name" >> "$log"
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

# Read the known failures, one expected message (an extended regular expression) per line
declare -A known_of
if [[ -f $known ]]; then
  while IFS= read -r line; do
    trim line "$line"
    [[ -z "$line" || "$line" == \#* ]] && continue
    trim name "${line%%|*}"
    message=
    [[ $line == *\|* ]] && trim message "${line#*|}"
    if [[ -z $message ]]; then
      echo "known failure $name has no expected message in $known"
      exit 1
    fi
    known_of[$name]+="$message"$'\n'
  done < "$known"
fi

# Lines that mark a failure in any testbench log, apart from the bare verdict line
failure_lines='\bERROR\b|MISMATCH|TEST FAILED|CHECK FAILED|RUN FAILED|%Error|%Fatal|Assertion failed'
bare_verdict='^TEST FAILED(: [0-9]+ (errors|mismatches))?$'

# Take a failed test as known only when it ran to its verdict and every failure line in its log
# matches one of its expected messages. Leave the messages matched, or the first line left over.
known_failure() {
  local name=$1 result=$2 log=$3 line message explained
  matched=
  unexplained=
  [[ -n "${known_of[$name]:-}" && -f $log ]] || return 1
  if [[ $result != FAIL ]]; then
    unexplained="a result of $result is never a known failure"
    return 1
  fi
  while IFS= read -r line; do
    [[ $line =~ $bare_verdict ]] && continue
    explained=
    while IFS= read -r message; do
      if [[ -n $message && $line =~ $message ]]; then
        explained=1
        [[ $'\n'$matched == *$'\n'"$message"$'\n'* ]] || matched+="$message"$'\n'
        break
      fi
    done <<< "${known_of[$name]}"
    if [[ -z $explained ]]; then
      unexplained=$line
      return 1
    fi
  done < <(grep -E "$failure_lines" "$log")
  [[ -n $matched ]]
}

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
  log="$build/logs/$name.log"
  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    if [[ -n "${known_of[$name]:-}" ]]; then
      echo "PASS  $name (listed as a known failure, which can now be removed)"
    else
      echo "PASS  $name"
    fi
  elif known_failure "$name" "$result" "$log"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name $result, expected message matched:"
    while IFS= read -r message; do
      echo "      $message"
    done <<< "${matched%$'\n'}"
  else
    failed=$((failed + 1))
    echo "FAIL  $name $result (log $log)"
    if [[ -n "${known_of[$name]:-}" ]]; then
      echo "      listed as a known failure, but not with this failure${unexplained:+: $unexplained}"
    fi
    tail -15 "$log" 2>/dev/null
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
