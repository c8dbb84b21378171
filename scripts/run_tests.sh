#!/usr/bin/env bash
# usage: run_tests.sh PLAN KNOWN_FAILURES LOG_DIR
# PLAN lines: name <tab> pattern a passing log must hold <tab> command
set -uo pipefail

plan=$1
known_file=$2
log_dir=$3
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-600}

[[ -s $plan ]] || { echo "no test plan in $plan" >&2; exit 2; }
[[ -f $known_file ]] || { echo "missing $known_file" >&2; exit 2; }
mkdir -p "$log_dir"

declare -A known
while read -r name reason; do
  [[ -z $name || $name == \#* ]] && continue
  [[ -n $reason ]] || { echo "$known_file: $name has no reason" >&2; exit 2; }
  known[$name]=$reason
done <"$known_file"

run_one() {
  local name=$1 pattern=$2 command=$3 log=$log_dir/$1.log start rc
  start=$SECONDS
  timeout --kill-after=10 "$limit" bash -c "$command" >"$log" 2>&1
  rc=$?
  if ((rc == 124 || rc == 137)); then
    echo "time-out after ${limit} s" >"$log_dir/$name.result"
  elif ((rc != 0)); then
    echo "exit status $rc" >"$log_dir/$name.result"
  elif grep -qE '^TEST [^ ]+ FAILED|^(%Error|ERROR)' "$log"; then
    echo "log reports an error" >"$log_dir/$name.result"
  elif ! grep -qE "$pattern" "$log"; then
    echo "log lacks /$pattern/" >"$log_dir/$name.result"
  else
    echo "ok $((SECONDS - start)) s" >"$log_dir/$name.result"
  fi
}

# run in parallel, report in plan order
names=()
while IFS=$'\t' read -r name pattern command; do
  [[ -z $name ]] && continue
  [[ -n $command ]] || { echo "bad plan line for $name" >&2; exit 2; }
  names+=("$name")
  rm -f "$log_dir/$name.result"
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  run_one "$name" "$pattern" "$command" &
done <"$plan"
wait

passed=0
failed=0
declare -A seen
for name in "${names[@]}"; do
  seen[$name]=1
  result=$(cat "$log_dir/$name.result" 2>/dev/null || echo "no result")
  if [[ $result == ok* ]]; then
    passed=$((passed + 1))
    printf '%-40s passed (%s)%s\n' "$name" "${result#ok }" "${known[$name]:+, listed as known}"
  elif [[ -n ${known[$name]:-} ]]; then
    printf '%-40s known: %s (%s)\n' "$name" "$result" "${known[$name]}"
  else
    failed=$((failed + 1))
    printf '%-40s FAILED: %s, see %s\n' "$name" "$result" "$log_dir/$name.log"
  fi
done
for name in "${!known[@]}"; do
  if [[ -z ${seen[$name]:-} ]]; then
    failed=$((failed + 1))
    printf '%-40s FAILED: listed as known but not in the run\n' "$name"
  fi
done

echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
