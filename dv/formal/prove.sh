#!/usr/bin/env bash
# Run every proof and summarize

set -u

build=${FORMAL_BUILD:-build/formal}
limit=${FORMAL_LIMIT:-240}

# Unit and task of each proof, the longest first
proofs=(
  "tbx_regs pass"
  "tbx_regs wait"
  "tbx_regs handshake"
  "tbx_pkt order"
  "tbx_regs protocol"
  "tbx_pkt reach"
  "tbx_time cancel"
  "tbx_pkt stream"
  "tbx_pkt_kinds stream"
  "tbx_pkt_kinds reach"
  "tbx_pkt_kinds order"
  "tbx_event"
  "tbx_regs rejected"
  "tbx_track"
  "tbx_pps prove"
  "tbx_pps reach"
  "tbx_pkt bound"
  "tbx_demod"
  "tbx_desc_fifo"
  "tbx_pkt held"
  "tbx_time prove"
  "tbx_pkt_kinds choice"
)

mkdir -p "$build"
begin=$(date +%s)

# Take job slots from a calling make's job server where there is one
server=""
fifo=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<< "${MAKEFLAGS:-}")
if [ -n "$fifo" ] && [ -p "$fifo" ]; then
  exec {server}<>"$fifo"
  jobs_max=${FORMAL_JOBS:-${#proofs[@]}}
else
  jobs_max=${FORMAL_JOBS:-$(( $(nproc) / 2 ))}
fi
[ "$jobs_max" -ge 1 ] || jobs_max=1
tokens=()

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

# Hold one token fewer than the proofs that run, because this script holds a slot of its own
return_tokens() {
  local running
  running=$(jobs -rp | wc -l)
  while [ "${#tokens[@]}" -gt 0 ] && [ "${#tokens[@]}" -ge "$running" ]; do
    printf '%s' "${tokens[-1]}" >&"$server"
    unset 'tokens[-1]'
  done
}

# Wait for a token before a proof starts beside the running ones. The read gives up every second
# to give back the tokens of proofs that ended meanwhile, which another job may be waiting for.
take_token() {
  local token
  while [ "$(jobs -rp | wc -l)" -gt "${#tokens[@]}" ]; do
    if IFS= read -r -N 1 -t 1 -u "$server" token; then
      tokens+=("$token")
    else
      return_tokens
    fi
  done
}

# Run the proofs side by side
echo "formal: ${#proofs[@]} proofs, at most $jobs_max at a time"
for proof in "${proofs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  if [ -n "$server" ]; then
    return_tokens
    take_token
  fi
  prove_one "$proof" &
done
wait
[ -z "$server" ] || return_tokens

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
