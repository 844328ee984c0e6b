#!/usr/bin/env bash
# usage: run_task.sh BUILD TIMEOUT JOB TASK
# runs one task of formal/JOB.sby and prints one PASS or FAIL line
set -u
cd "$(dirname "$0")"
build=$1
limit=$2
name=$3
task=$4
log=$build/${name}_$task.log

start=$(date +%s)
timeout "$limit" sby -f -d "$build/${name}_$task" "$name.sby" "$task" > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
if [ $status -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log"; then
  echo "PASS  $name $task ${seconds}s"
else
  result=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-)
  echo "FAIL  $name $task ${seconds}s ${result:-exit $status}"
fi
