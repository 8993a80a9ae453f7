#!/usr/bin/env bash
# Draw and run one-line RTL faults against the unit tests
#
#   mutants.sh draw SEED TEST CONTROL DATA FILE...   append CONTROL control-logic rows and DATA datapath rows
#   mutants.sh run                            apply each row to a copy and run its test
set -uo pipefail
table=dv/mutants.tsv
build=${BUILD:-build}

control_ops=(' == @ != ' ' != @ == ' ' && @ || ' ' || @ && ' 'if (@if (!' ' < @ >= ' ' > @ <= ' ' >= @ > ')
data_ops=(' + @ - ' ' - @ + ' "1'b1@1'b0" "1'b0@1'b1" ' ^ @ & ' ' & @ ^ ' ' | @ & ' '>>> @>> ' " '0;@ '1;")

# List candidate lines of the logic part of a file: no comments, declarations or checks
candidates() {
  awk -v file="$1" '
    /`ifndef SYNTHESIS/ { stop = 1 }
    stop { next }
    /^[[:space:]]*\/\// { next }
    /assert|property|\$display|\$error|localparam|parameter|typedef|input|output|import|rst_ni|for \(/ { next }
    /^[[:space:]]*[A-Za-z0-9_]+[[:space:]]*=[^=;]*,[[:space:]]*$/ { next }
    { printf "%s:%d\n", file, NR }
  ' "$1"
}

# Pick the first operator of a class that applies to a line
pick() {
  local text=$1
  shift
  local op from to
  for op in "$@"; do
    from=${op%%@*}
    to=${op#*@}
    if [[ "$text" == *"$from"* ]]; then
      printf '%s\t%s\n' "$from" "$to"
      return 0
    fi
  done
  return 1
}

draw() {
  local seed=$1 test=$2 half=$3 count=$(($3 + $4))
  shift 4
  local control=0 data=0 id
  [[ -f $table ]] || printf '# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL, never to the product.\n# id\tfile\tline\tkind\told line\tnew line\ttest\twaiver\n' > "$table"
  id=$(grep -o '^M[0-9]*' "$table" | tr -d M | sort -n | tail -n 1)
  id=$((10#${id:-0}))
  while read -r place; do
    local file=${place%%:*} line=${place##*:} text kind fault from to
    text=$(sed -n "${line}p" "$file")
    if (( control < half )) && fault=$(pick "$text" "${control_ops[@]}"); then
      kind=control
      control=$((control + 1))
    elif (( data < count - half )) && fault=$(pick "$text" "${data_ops[@]}"); then
      kind=data
      data=$((data + 1))
    else
      continue
    fi
    from=${fault%%$'\t'*}
    to=${fault#*$'\t'}
    id=$((id + 1))
    local old new
    old=$(sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$text")
    new=${old/"$from"/"$to"}
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$table"
    echo "drew M$(printf %02d $id) $kind $file:$line"
    (( control + data >= count )) && break
  done < <(for file in "$@"; do candidates "$file"; done \
             | shuf --random-source=<(yes "$seed"))
}

# Add user and system seconds from a TIMEFORMAT='%U %S' file
cpu_seconds() {
  awk '{ total += $1 + $2 } END { printf "%.1f", total }' "$1" 2> /dev/null || echo 0
}

# Apply one row to a copy, build the test's bench there and run the test; print the outcome
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 bench=$7
  local copy="$build/mutants/$id" found result=missing limit=900 cpu start=$EPOCHSECONDS
  local outcome build_cpu test_cpu
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv scripts sw Makefile "$copy/"

  # Find the drawn line by its text, nearest to where it was drawn
  # Pass the texts through the environment, because awk -v would expand backslashes
  found=$(OLD="$old" awk -v n="$line" '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { d = NR - n; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$file")
  if [[ -z "$found" ]]; then
    echo "$id line-gone $test"
    return
  fi
  NEW="$new" awk -v n="$found" \
    'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } { print }' \
    "$file" > "$copy/$file"

  # A test that fails on the product proves nothing about a mutant
  if grep -q "^$test[[:space:]]*|" dv/known_failures.txt 2> /dev/null; then
    echo "$id known-failure-test $test"
    return
  fi
  grep -h "^$test[[:space:]]*|" dv/lists/*.txt > "$copy/mutant.txt"
  if [[ ! -s "$copy/mutant.txt" ]]; then
    echo "$id no-test $test"
    return
  fi

  # Allow five times the test's CPU time in the product run, and at least five minutes
  if [[ -s "$build/times/$test" ]]; then
    cpu=$(< "$build/times/$test")
    limit=$(( 5 * cpu > 300 ? 5 * cpu : 300 ))
  fi

  # Build the copy without coverage counters or C++ optimisation, because it runs one short test and
  # the optimised build of the pacer bench alone takes six minutes of CPU. Turn off Verilator's DFG
  # pass as well, whose numbered temporaries change the model header for many faults, and with the
  # header every object of the bench.
  (cd "$copy" && BUILD=build JOBS=1 COVERAGE=0 TB_OPT_LEVEL=-O0 EXTRA_VERILATOR_FLAGS=-fno-dfg \
     TIMEOUT=$limit bash scripts/run_tests.sh mutant.txt > run.log 2>&1)
  [[ -f "$copy/build/results/$test" ]] && read -r result < "$copy/build/results/$test"
  case $result in
    PASS) outcome=survived ;;
    FAIL) outcome=killed ;;
    TIMEOUT) outcome=timeout ;;
    *) outcome=build-error ;;
  esac
  build_cpu=$(cpu_seconds "$copy/build/cpu/build_$bench")
  test_cpu=$(cpu_seconds "$copy/build/cpu/$test")
  echo "$id $outcome $test, build $build_cpu s, test $test_cpu s of CPU, $((EPOCHSECONDS - start)) s wall"
  if [[ -z "${KEEP:-}" ]]; then
    rm -rf "$copy/build/"*/*.o "$copy/build/"*/*.a "$copy/build/"*/*.gch
  fi
}

case ${1:-} in
  draw)
    shift
    draw "$@"
    ;;
  run)
    mkdir -p "$build"
    export -f run_one cpu_seconds
    export build
    CCACHE_DIR=${CCACHE_DIR:-$(realpath "$build")/ccache}
    export CCACHE_DIR
    rows=$(grep -vc '^#' "$table")
    echo "running $rows mutants, ${JOBS:-4} at a time"

    # Start the first copy of every bench before the second of any, so that the later copies of a
    # bench find its unchanged objects in ccache
    declare -A copies
    grep -v '^#' "$table" | while IFS=$'\t' read -r id file line kind old new test waiver; do
      bench=$(grep -h "^$test[[:space:]]*|" dv/lists/*.txt | head -n 1 | cut -d'|' -f2 | tr -d ' ')
      bench=${bench:-none}
      copies[$bench]=$(( ${copies[$bench]:-0} + 1 ))
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "${copies[$bench]}" "$id" "$file" "$line" "$old" "$new" "$test" "$bench"
    done | sort -s -t$'\t' -k1,1n | while IFS=$'\t' read -r rank id file line old new test bench; do
      printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "$bench"
    done | xargs -0 -n 7 -P "${JOBS:-4}" bash -c 'run_one "$@"' _ | tee "$build/mutants.log"
    sort "$build/mutants.log" > "$build/mutants.txt"

    # Add the CPU time of the copies
    awk '$4 == "build" { builds += $5; tests += $8 }
      END { printf "cpu time of the copies: %.0f s in builds, %.0f s in tests\n", builds, tests }' \
      "$build/mutants.txt"
    killed=$(grep -c ' killed ' "$build/mutants.txt")
    waived=0
    survived=""
    for id in $(grep -v ' killed ' "$build/mutants.txt" | cut -d' ' -f1); do
      if grep -v '^#' "$table" | awk -F'\t' -v id="$id" '$1 == id && $8 != ""' | grep -q .; then
        waived=$((waived + 1))
      else
        survived="$survived $id"
      fi
    done
    echo "mutants killed: $killed of $rows, waived: $waived, not killed:${survived:- none}"
    [[ -z "$survived" && $waived -le 2 && $(wc -l < "$build/mutants.txt") -eq $rows ]]
    ;;
  *)
    echo "usage: mutants.sh draw SEED TEST CONTROL DATA FILE... | run"
    exit 2
    ;;
esac
