#!/bin/bash
# Run one gearbox proof task and print a summary line
set -u

task=${1:?usage: run.sh TASK BUILD_DIR}
work=${2:?usage: run.sh TASK BUILD_DIR}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$work"
work=$(cd "$work" && pwd)
log="$work/$task.log"

# Stop a task only where its solver hangs. The longest task takes about two minutes under a
# full CI load.
limit=1800

# Run from the source folder, so that the file list resolves
echo "gearbox formal: task $task, log in $log"
start=$(date +%s)
(cd "$here" && timeout $limit sby -f -d "$work/$task" gearbox.sby "$task") > "$log" 2>&1
code=$?
elapsed=$(($(date +%s) - start))

# Name what was proved, reached or failed
status=$(ls "$work/$task"/PASS "$work/$task"/FAIL "$work/$task"/UNKNOWN "$work/$task"/ERROR 2>/dev/null | head -1)
if [ -n "$status" ]; then
  grep -E "assertion|cover statement" "$status" | sed -E 's/ at [^ ]+( step [0-9]+)?$/\1/; s/al_gearbox_formal\.//; s/\\//g'
fi
python3 "$here/../check_properties.py" "$work/$task"
properties=$?

# Only a finished run that reports PASS and holds its properties counts
if [ "$code" -eq 0 ] && [ "$properties" -eq 0 ] && grep -q "DONE (PASS" "$log"; then
  echo "gearbox $task: passed in $elapsed s"
  echo "gearbox $task: 1 passed, 0 failed"
  exit 0
fi
echo "gearbox $task: failed with exit code $code after $elapsed s"
tail -5 "$log"
echo "gearbox $task: 0 passed, 1 failed"
exit 1
