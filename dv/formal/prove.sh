#!/usr/bin/env bash
# Run every proof and summarize

set -u

build=${FORMAL_BUILD:-build/formal}
limit=${FORMAL_LIMIT:-240}

# Unit and task of each proof
proofs=(
  "tbx_desc_fifo"
  "tbx_time"
  "tbx_regs handshake"
  "tbx_regs rejected"
  "tbx_regs wait"
  "tbx_pkt held"
  "tbx_pkt bound"
  "tbx_pkt stream"
  "tbx_pkt order"
  "tbx_demod"
)

mkdir -p "$build"
passed=0
failed=0
failures=()
begin=$(date +%s)

for proof in "${proofs[@]}"; do
  read -r unit task <<< "$proof"
  name=$unit${task:+_$task}
  log=$build/$name.log
  start=$(date +%s)
  echo "formal: $name running"

  # Give each proof its own time limit, because an unfinished proof is a failure
  timeout "$limit" sby -f "dv/formal/$unit.sby" ${task:+"$task"} -d "$build/$name" > "$log" 2>&1
  rc=$?

  seconds=$(( $(date +%s) - start ))
  if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$log"; then
    passed=$((passed + 1))
    echo "formal: $name PASS in ${seconds} s"
  else
    failed=$((failed + 1))
    if [ $rc -eq 124 ]; then
      verdict="TIMEOUT (limit ${limit} s)"
    else
      verdict=$(grep -ao "DONE ([A-Z]*" "$log" | tail -n 1 | sed 's/DONE (//')
      verdict=${verdict:-ERROR}
    fi
    failures+=("$name")
    echo "formal: $name $verdict in ${seconds} s, see $log"
    grep -a "failed assertion" "$log" | sed 's/^/formal:   /'
  fi
done

echo "formal: ${#proofs[@]} proofs in $(( $(date +%s) - begin )) s"
if [ $failed -ne 0 ]; then
  echo "formal: failing ${failures[*]}"
fi
echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
