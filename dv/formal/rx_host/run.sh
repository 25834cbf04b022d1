#!/bin/bash
# Run one task of the receiver host proof and print a summary line
set -u

task=${1:?usage: run.sh TASK BUILD_DIR}
task=${task//-/_}
work=${2:?usage: run.sh TASK BUILD_DIR}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$work"
work=$(cd "$work" && pwd)
log="$work/$task.log"

# Stop a task only where its solver hangs. The longest task takes about four minutes under a
# full CI load.
limit=1800

# Run from the source folder, so that the file list resolves
echo "rx host formal: task $task, log in $log"
start=$(date +%s)

# Set a short TMPDIR, because the solver hangs when its temporary folder has a long path
(cd "$here" && TMPDIR=/tmp timeout $limit sby -f -d "$work/$task" rx_host.sby "$task") > "$log" 2>&1
code=$?
elapsed=$(($(date +%s) - start))

# Name what was proved, reached or failed
status=$(ls "$work/$task"/PASS "$work/$task"/FAIL "$work/$task"/UNKNOWN "$work/$task"/ERROR 2>/dev/null | head -1)
if [ -n "$status" ]; then
  grep -E "returned|assertion|cover statement" "$status" \
    | sed -E 's/^ +//; s/ at [^ ]+\.sv:[^ ]+//; s/al_rx_host_formal\.\\u_check\.//'
fi
python3 "$here/../check_properties.py" "$work/$task"
properties=$?

# Only a finished run that reports PASS and holds its properties counts
if [ "$code" -eq 0 ] && [ "$properties" -eq 0 ] && grep -q "DONE (PASS" "$log"; then
  echo "rx host $task: passed in $elapsed s"
  echo "rx host $task: 1 passed, 0 failed"
  exit 0
fi
echo "rx host $task: failed with exit code $code after $elapsed s"
tail -8 "$log"
echo "rx host $task: 0 passed, 1 failed"
exit 1
