#!/bin/bash
# Run the gearbox proofs and print a summary line
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
work=${1:?usage: run.sh BUILD_DIR}
rm -rf "$work"
mkdir -p "$work"
cd "$work" || exit 1

# Point the file list at the source tree
sed "s#^rtl/#$root/rtl/#; s#^dv/#$root/dv/#" "$root/dv/formal/gearbox/gearbox.sby" > gearbox.sby

passed=0
failed=0
for task in order_prove rate_prove order_bmc rate_cover; do
  echo "formal: $task"
  if timeout 600 sby -f gearbox.sby "$task" > "$task.log" 2>&1 && grep -q "DONE (PASS" "$task.log"; then
    echo "PASS: $task"
    passed=$((passed + 1))
  else
    echo "FAIL: $task (see $work/$task.log)"
    tail -5 "$task.log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
