#!/usr/bin/env bash
set -u
formal=$(cd "$(dirname "$0")" && pwd)
proofs=${1:-}
cd "$formal/$proofs" || exit 1
report=build/formal${proofs:+-$proofs}
out=$formal/../$report
limit=${FORMAL_TIME_LIMIT:-900}
passed=0
failed=0

for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    failed=$((failed + 1))
  fi
done
if [ "$failed" -ne 0 ]; then
  echo "$passed passed, $failed failed"
  exit 1
fi

mkdir -p "$out"
for file in *.sby; do
  proof=${file%.sby}
  tasks=$(sby --dumptasks "$file")
  for task in ${tasks:-.}; do
    if [ "$task" = . ]; then
      name=$proof
      task=
    else
      name=${proof}_$task
    fi
    start=$(date +%s)
    timeout "$limit" sby -f -d "$out/$name" "$file" $task > "$out/$name.log" 2>&1
    status=$?
    seconds=$(($(date +%s) - start))
    mode=$(sed -n -e 's/^mode \([a-z]*\)$/\1/p' -e "s/^$task: *mode \([a-z]*\)$/\1/p" "$file")
    depth=$(sed -n -e 's/^depth \([0-9]*\)$/\1/p' -e "s/^$task: *depth \([0-9]*\)$/\1/p" "$file")
    if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$out/$name.log"; then
      if [ "$mode" = bmc ]; then
        kind="bounded to depth $depth"
      elif [ "$mode" = cover ]; then
        kind="every cover reached within depth $depth"
      elif grep -q "successful proof by k-induction" "$out/$name.log"; then
        kind="k-induction"
      elif grep -q "^abc pdr" "$file"; then
        kind="pdr"
      else
        kind="unknown kind"
      fi
      echo "$name: passed, $kind, $seconds s"
      passed=$((passed + 1))
    else
      if [ "$status" -eq 124 ]; then
        reason="timed out after $limit s"
      else
        reason=$(grep -o "DONE ([A-Z]*" "$out/$name.log" | tail -1 | sed 's/DONE (//')
      fi
      echo "$name: FAILED (${reason:-no result}), see $report/$name.log"
      failed=$((failed + 1))
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
