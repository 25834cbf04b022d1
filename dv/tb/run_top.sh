#!/bin/sh
# Directed top-level tests, several processes at a time

bin=$1
dir=$2
jobs=$3
args=$4

start=$(date +%s)
tests=$($bin $args --list) || { echo "cannot list the tests"; echo "0 passed, 1 failed"; exit 1; }

# Leave out the cases named in SKIP, which run under a target of their own
if [ -n "${SKIP:-}" ]; then
  tests=$(for name in $tests; do case " $SKIP " in *" $name "*) ;; *) echo "$name" ;; esac; done)
  echo "left out: $SKIP"
fi
echo "directed tests: $(echo $tests | wc -w), $jobs at a time"

# One process per test, each with a wall-clock limit
for name in $tests; do
  echo "$name"
done | xargs -P "$jobs" -I NAME sh -c "timeout 3600 $bin $args --test NAME > $dir/top-NAME.log 2>&1; echo \"\$(grep -E '^(PASS|FAIL) ' $dir/top-NAME.log || echo 'FAIL NAME (no result, exit code '\$?')')\""

# Count results; a log without its result line counts as failed
passed=0
failed=0
for name in $tests; do
  log=$dir/top-$name.log
  if grep -q "^PASS $name " "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "--- $name"
    grep -E "FAIL|stopped" "$log" | head -n 20
  fi
done

echo "directed tests took $(($(date +%s) - start)) s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
