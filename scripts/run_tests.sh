#!/usr/bin/env bash
set -uo pipefail

# --runs-only leaves the report to a later --report-only call on the whole plan, so that groups
# of runs can share one log folder
mode=all
if [[ ${1:-} == --runs-only || ${1:-} == --report-only ]]; then
  mode=${1#--}
  shift
fi
plan=$1
known_file=$2
log_dir=$3
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-600}

[[ -s $plan ]] || { echo "error: no test plan in $plan" >&2; exit 2; }
[[ -f $known_file ]] || { echo "error: missing $known_file" >&2; exit 2; }
if [[ $mode == all ]]; then
  rm -rf "$log_dir"
fi
mkdir -p "$log_dir"

# under a parallel make that runs several steps side by side, every run but the one on this
# job's own slot takes a slot of that make, so the steps together stay within its -j.
slots=
if [[ ${MAKEFLAGS:-} =~ --jobserver-auth=fifo:([^[:space:]]+) && -p ${BASH_REMATCH[1]} ]]; then
  exec {slots}<>"${BASH_REMATCH[1]}"
fi
own_run=
token=

# a token from the make, or none when the own slot is free
take_slot() {
  token=
  [[ -n $slots ]] || return 0
  while [[ -n $own_run && " $(jobs -rp | tr '\n' ' ') " == *" $own_run "* ]]; do
    IFS= read -r -t 1 -n 1 -u "$slots" token && return 0
  done
  token=
  own_run=
}

declare -A known
while read -r name reason; do
  [[ -z $name || $name == \#* ]] && continue
  [[ -n $reason ]] || { echo "error: $known_file gives no reason for $name" >&2; exit 2; }
  # surviving mutants are the mutant runner's to report
  [[ $name == mutant.* ]] && continue
  known[$name]=$reason
done <"$known_file"

# one result line per test: name, then "ok" or the failure
judge() {
  local run=$1 expected=$2 log=$3 rc=$4 seconds=$5 test
  local -A status
  if [[ $expected == - ]]; then
    if ((rc == 0)) && grep -qE '^[1-9][0-9]* passed, 0 failed$' "$log"; then
      echo "$run	ok $(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1), $seconds s"
    else
      echo "$run	exit status $rc, $(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" || echo no count)"
    fi
    return
  fi
  local failure=
  if ((rc == 124 || rc == 137)); then
    failure="time-out after $limit s"
  elif ((rc != 0)) || grep -qE '^(%Error|ERROR)' "$log"; then
    failure="exit status $rc: $(grep -m1 -E '^(%Error|ERROR)' "$log")"
  fi
  for test in $expected; do status[$test]=${failure:-missing from the log}; done
  while read -r test verdict; do
    if [[ $verdict == PASSED && ${status[$test]:-} != FAILED ]]; then
      status[$test]=PASSED
    else
      status[$test]=FAILED
    fi
  done < <(sed -nE 's/^TEST ([^ ]+) (PASSED|FAILED).*/\1 \2/p' "$log")
  local blamed=
  for test in "${!status[@]}"; do
    local name=$run
    [[ $expected == "$test" ]] || name=$run.$test
    case ${status[$test]} in
      PASSED) echo "$name	ok $seconds s" ;;
      FAILED) echo "$name	reported FAILED" && blamed=1 ;;
      *) echo "$name	${status[$test]}" && blamed=1 ;;
    esac
  done
  if [[ -n $failure && -z $blamed ]]; then
    echo "$run	$failure"
  fi
}

run_one() {
  local run=$1 expected=$2 command=$3 slot=$4 log=$log_dir/$1.log start rc
  start=$SECONDS
  timeout --kill-after=10 "$limit" bash -c "$command" >"$log" 2>&1
  rc=$?
  [[ -z $slot ]] || printf '%s' "$slot" >&"$slots"
  judge "$run" "$expected" "$log" "$rc" "$((SECONDS - start))" | sort >"$log_dir/$run.result"
}

# runs go in parallel, results are printed in plan order
runs=()
while IFS=$'\t' read -r run expected command; do
  [[ -z $run ]] && continue
  [[ -n $command ]] || { echo "error: bad plan line for $run" >&2; exit 2; }
  runs+=("$run")
  [[ $mode != report-only ]] || continue
  rm -f "$log_dir/$run.result"
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  take_slot
  run_one "$run" "$expected" "$command" "$token" &
  [[ -n $token || -z $slots ]] || own_run=$!
done <"$plan"
wait
[[ $mode != runs-only ]] || exit 0

passed=0
failed=0
declare -A seen
for run in "${runs[@]}"; do
  [[ -s $log_dir/$run.result ]] || echo "$run	no result" >"$log_dir/$run.result"
  while IFS=$'\t' read -r name result; do
    seen[$name]=1
    if [[ $result == ok* ]]; then
      passed=$((passed + 1))
      printf '%-48s passed (%s)%s\n' "$name" "${result#ok }" "${known[$name]:+, listed as known}"
    elif [[ -n ${known[$name]:-} ]]; then
      printf '%-48s known: %s (%s)\n' "$name" "$result" "${known[$name]}"
    else
      failed=$((failed + 1))
      printf '%-48s FAILED: %s, log %s\n' "$name" "$result" "$log_dir/$run.log"
    fi
  done <"$log_dir/$run.result"
done
for name in "${!known[@]}"; do
  if [[ -z ${seen[$name]:-} ]]; then
    failed=$((failed + 1))
    printf '%-48s FAILED: listed as known but not run\n' "$name"
  fi
done

echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
