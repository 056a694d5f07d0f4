#!/bin/sh
# Usage: prove.sh NAME SBY_FILE TASK WORK_DIR, with TASK - for a file without tasks
set -u
name=$1
sby_file=$2
task=$3
if [ "$task" = "-" ]; then
  task=""
fi
work=$4

mkdir -p "$(dirname "$work")"
sby -f -d "$work" "$sby_file" $task
status=$?

kind=$(awk -v task="$task" '
  /^\[/ { section = $0; next }
  section == "[options]" && ($1 == "mode" || $1 == task ":") {
    if ($1 == "mode") print $2; else if ($2 == "mode") print $3
  }' "$sby_file" | head -n 1)
depth=$(awk -v task="$task" '
  /^\[/ { section = $0; next }
  section == "[options]" && ($1 == "depth" || ($1 == task ":" && $2 == "depth")) {
    print $NF
  }' "$sby_file" | head -n 1)

if [ "$status" -eq 0 ] && grep -q 'DONE (PASS' "$work/logfile.txt"; then
  if [ "$kind" = "bmc" ]; then
    echo "PASS formal_$name bounded to $depth cycles"
  elif [ "$kind" = "cover" ]; then
    echo "PASS formal_$name covered within $depth cycles"
  else
    echo "PASS formal_$name unbounded"
  fi
else
  echo "FAIL formal_$name (sby exit $status)"
  exit 1
fi
