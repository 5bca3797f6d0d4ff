#!/usr/bin/env bash
# Run every proof and summarize

set -u

build=${FORMAL_BUILD:-build/formal}
limit=${FORMAL_LIMIT:-240}

# Unit and task of each proof
proofs=(
  "tbx_desc_fifo"
  "tbx_time prove"
  "tbx_time cancel"
  "tbx_pps prove"
  "tbx_pps reach"
  "tbx_regs handshake"
  "tbx_regs rejected"
  "tbx_regs wait"
  "tbx_regs protocol"
  "tbx_regs pass"
  "tbx_pkt held"
  "tbx_pkt bound"
  "tbx_pkt stream"
  "tbx_pkt order"
  "tbx_pkt reach"
  "tbx_demod"
  "tbx_track"
)

mkdir -p "$build"
jobs_max=${FORMAL_JOBS:-$(( $(nproc) / 2 ))}
[ "$jobs_max" -ge 1 ] || jobs_max=1
begin=$(date +%s)

# Run one proof and leave its verdict beside its log
prove_one() {
  local unit task name log start rc seconds verdict
  read -r unit task <<< "$1"
  name=$unit${task:+_$task}
  log=$build/$name.log
  start=$(date +%s)
  rm -f "$build/$name.verdict"
  echo "formal: $name running"

  # Give each proof its own time limit, because an unfinished proof is a failure
  timeout "$limit" sby -f "dv/formal/$unit.sby" ${task:+"$task"} -d "$build/$name" > "$log" 2>&1
  rc=$?

  seconds=$(( $(date +%s) - start ))
  if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$log"; then
    echo "PASS" > "$build/$name.verdict"
    echo "formal: $name PASS in ${seconds} s"
  else
    if [ $rc -eq 124 ]; then
      verdict="TIMEOUT (limit ${limit} s)"
    else
      verdict=$(grep -ao "DONE ([A-Z]*" "$log" | tail -n 1 | sed 's/DONE (//')
      verdict=${verdict:-ERROR}
    fi
    echo "$verdict" > "$build/$name.verdict"
    echo "formal: $name $verdict in ${seconds} s, see $log"
    grep -a "failed assertion" "$log" | sed 's/^/formal:   /'
  fi
}

# Run the proofs side by side
echo "formal: ${#proofs[@]} proofs, $jobs_max at a time"
for proof in "${proofs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  prove_one "$proof" &
done
wait

# Count the verdicts, a missing one as a failure
passed=0
failed=0
failures=()
for proof in "${proofs[@]}"; do
  read -r unit task <<< "$proof"
  name=$unit${task:+_$task}
  if [ "$(cat "$build/$name.verdict" 2>/dev/null)" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name")
  fi
done

echo "formal: ${#proofs[@]} proofs in $(( $(date +%s) - begin )) s"
if [ $failed -ne 0 ]; then
  echo "formal: failing ${failures[*]}"
fi
echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
