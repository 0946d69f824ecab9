#!/usr/bin/env bash
# Run one SymbiYosys task and pass on PASS only

set -u

if [ $# -ne 3 ]; then
  echo "usage: run_proof.sh SBY_FILE TASK BUILD_PREFIX" >&2
  exit 2
fi

sby_file=$(realpath "$1")
task=$2
prefix=$(realpath -m "$3")
workdir="${prefix}_${task}"
log="${workdir}.log"

mkdir -p "$(dirname "$prefix")"
command -v sby > /dev/null || { echo "formal: sby not found, $task FAILED"; exit 1; }

# Run in the folder of the .sby file, so that its [files] paths resolve. Each
# task gets its own work folder and status database, because tasks of one file
# run side by side and a shared database is removed by the next task to start.
start=$(date +%s)
(cd "$(dirname "$sby_file")" && sby -f -d "$workdir" "$(basename "$sby_file")" "$task") > "$log" 2>&1
code=$?
elapsed=$(( $(date +%s) - start ))

# Read the verdict from the status file; a missing file is a failure
status="MISSING"
if [ -f "$workdir/status" ]; then
  status=$(awk 'NR==1{print $1}' "$workdir/status")
fi

grep -E "summary: (engine|successful|Elapsed)|DONE \(" "$log" | sed 's/^SBY *[0-9:]* *\[[^]]*\] */  /'
if [ "$status" = "PASS" ] && [ $code -eq 0 ]; then
  echo "formal: $task PASS in ${elapsed} s ($log)"
  exit 0
fi
echo "formal: $task $status (sby exit $code) after ${elapsed} s, log $log"
tail -20 "$log"
exit 1
