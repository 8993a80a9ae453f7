#!/usr/bin/env bash
# Build each testbench once, run the listed tests in parallel and count the results
set -u
lists=("${@:-dv/lists/*.txt}")
build=${BUILD:-build}
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
known=dv/known_failures.txt
mkdir -p "$build/logs" "$build/results"

trim() { sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$1"; }

# Run one test and leave PASS or FAIL in its result file
run_one() {
  local name=$1 bench=$2 args=$3 check=$4
  local log="$build/logs/$name.log" outdir="$build/out/$name" start result=FAIL
  mkdir -p "$outdir"
  start=$(date +%s)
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
  echo "done  $name $result $(( $(date +%s) - start )) s"
}
export -f run_one
export build seed

# Read the lists
names=()
declare -A bench_of args_of check_of benches
while IFS='|' read -r name bench args check; do
  name=$(trim "$name")
  [[ -z "$name" || "$name" == \#* ]] && continue
  names+=("$name")
  bench_of[$name]=$(trim "$bench")
  args_of[$name]=$(trim "$args")
  check_of[$name]=$(trim "${check:-}")
  benches[${bench_of[$name]}]=1
done < <(cat ${lists[@]})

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
export -f build_one

# Build every testbench, two compile jobs each and the long whole-path benches first, because
# the single-threaded Verilator step of one bench would otherwise leave the other cores idle
for bench in "${!benches[@]}"; do
  case $bench in
    tb_top | tb_signal_path) echo "0 $bench" ;;
    *) echo "1 $bench" ;;
  esac
done | sort | cut -d' ' -f2 | xargs -n 1 -P "$(( jobs > 1 ? jobs / 2 : 1 ))" bash -c 'build_one "$1"' _

# Run the tests, the long whole-path benches first so the others fill in around them
rm -f "$build"/results/*
for pass in long short; do
  for name in "${names[@]}"; do
    case ${bench_of[$name]} in
      tb_top | tb_signal_path) [[ $pass == long ]] || continue ;;
      *) [[ $pass == short ]] || continue ;;
    esac
    printf '%s\0%s\0%s\0%s\0' "$name" "${bench_of[$name]}" "${args_of[$name]}" "${check_of[$name]}"
  done
done | xargs -0 -n 4 -P "$jobs" bash -c 'run_one "$@"' _

# Count in list order
passed=0
failed=0
known_failed=0
for name in "${names[@]}"; do
  if [[ "$(cat "$build/results/$name" 2>/dev/null)" == PASS ]]; then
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
