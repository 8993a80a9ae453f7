#!/usr/bin/env bash
# Build each testbench once, run every listed test and count the results
set -u
lists=("${@:-dv/lists/*.txt}")
build=${BUILD:-build}
seed=${SEED:-1}
known=dv/known_failures.txt
mkdir -p "$build/logs"

passed=0
failed=0
known_failed=0
declare -A built

trim() { sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$1"; }

while IFS='|' read -r name bench args check; do
  name=$(trim "$name")
  [[ -z "$name" || "$name" == \#* ]] && continue
  bench=$(trim "$bench")
  args=$(trim "$args")
  check=$(trim "${check:-}")
  log="$build/logs/$name.log"

  # Build the testbench on first use
  if [[ -z "${built[$bench]:-}" ]]; then
    echo "build $bench"
    if make -s BUILD="$build" tb TB="$bench" > "$build/logs/build_$bench.log" 2>&1; then
      built[$bench]=ok
    else
      built[$bench]=fail
      tail -20 "$build/logs/build_$bench.log"
    fi
  fi

  result=FAIL
  if [[ "${built[$bench]}" == ok ]]; then
    echo "run   $name"
    start=$(date +%s)
    outdir="$build/out/$name"
    mkdir -p "$outdir"
    if timeout 1800 "$build/$bench/V$bench" +verilator+seed+"$seed" \
          +verilator+rand+reset+2 +outdir="$outdir" $args > "$log" 2>&1 \
       && grep -q "TEST PASSED" "$log" && ! grep -q -e "TEST FAILED" -e "%Error" "$log"; then
      result=PASS
      if [[ -n "$check" ]]; then
        if ! (export OUTDIR="$outdir"; eval "$check") >> "$log" 2>&1; then
          result=FAIL
        fi
      fi
    fi
    echo "      $name $(( $(date +%s) - start )) s"
  fi

  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    echo "PASS  $name"
  elif [[ -f $known ]] && grep -qx "$name" "$known"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name (listed in the known issues)"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (log $log)"
    tail -15 "$log" 2>/dev/null
  fi
done < <(cat ${lists[@]})

echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
