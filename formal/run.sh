#!/usr/bin/env bash
# Run every formal proof and count the results
set -u
build=$(realpath -m "${BUILD:-build}")/formal
cd "$(dirname "$0")"
jobs=${JOBS:-2}
limit=${FORMAL_TIMEOUT:-300}
mkdir -p "$build"

# Proofs as file or file:task, the longest first
proofs=(
  model_store.sby
  tree_engine.sby:issue
  tree_engine.sby:order
  record_writer.sby:records
  tree_engine.sby:verdict_bound
  beat_slots.sby
  record_writer.sby:writes
  fifo.sby:depth2
  fifo.sby:depth3
  fifo.sby:depth4
  fifo.sby:depth5
)

# Name the assertion behind each failed output of an abc run
explain() {
  local dir=$1
  python3 - "$dir" <<'PY'
import json, re, sys
d = sys.argv[1]
try:
    names = [a[-1].lstrip('\\') for a in json.load(open(f'{d}/model/design_aiger.ywa'))['asserts']]
    lines = open(f'{d}/model/design_prep.il').read().split('\n')
except OSError:
    sys.exit(0)
where = {}
for i, line in enumerate(lines):
    m = re.match(r'\s*cell \$assert \\_witness_\.(\S+)', line)
    j = i - 1
    while m and j > 0 and 'attribute' in lines[j]:
        s = re.search(r'attribute \\src "([^"]+)"', lines[j])
        if s:
            where[m.group(1)] = s.group(1)
        j -= 1
for line in open(f'{d}/logfile.txt'):
    m = re.search(r'Output (\d+) of miter .* asserted in frame (\d+)', line)
    if m and int(m.group(1)) < len(names):
        print(f'  failed {where.get(names[int(m.group(1))], names[int(m.group(1))])} in frame {m.group(2)}')
PY
}

# Run one proof and leave PASS or FAIL in its result file
run_one() {
  local file=$1 task=$2
  local name=${file%.sby}${task:+_$task}
  local dir="$build/$name" start=$EPOCHSECONDS result=FAIL
  echo "start $name"
  if timeout "$limit" sby -f -d "$dir" "$file" $task > "$build/$name.log" 2>&1 \
     && grep -q "DONE (PASS" "$build/$name.log"; then
    result=PASS
  fi
  echo "$result" > "$build/$name.result"
  echo "done  $name $result $((EPOCHSECONDS - start)) s"
  if [[ $result == FAIL ]]; then
    grep -E "DONE|failed assertion" "$build/$name.log" | sed 's/^/  /' | tail -4
    explain "$dir"
  fi
}

rm -f "$build"/*.result
running=0
for proof in "${proofs[@]}"; do
  task=""
  [[ $proof == *:* ]] && task=${proof##*:}
  run_one "${proof%%:*}" "$task" &
  running=$((running + 1))
  if (( running >= jobs )); then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=$(grep -l PASS "$build"/*.result 2>/dev/null | wc -l)
failed=$(( ${#proofs[@]} - passed ))
echo "formal: $passed proofs passed, $failed failed"
(( failed == 0 ))
