#!/bin/sh
# Directed top-level tests, several processes at a time

bin=$1
dir=$2
jobs=$3
args=$4

start=$(date +%s)
case_status="sh $(dirname "$0")/../common/run_case.sh"

# Stop a case only where it hangs, short of CI's own limit of two hours, so that the hang is
# named. The longest case takes under a minute under a full CI load.
limit=5400

# Take a shared slot for each case where the caller set them up. The cases named
# in AL_LONG_CASES start first and ask for a free slot more often than the others.
slot=
[ -n "${AL_SLOTS:-}" ] && slot="python3 $(dirname "$0")/../slots.py --poll \$poll --"
long=" ${AL_LONG_CASES:-} "

tests=$($bin $args --list) || { echo "cannot list the tests"; echo "0 passed, 1 failed"; exit 1; }

# Keep only the cases named in ONLY where it is set, each of which must exist
if [ -n "${ONLY+set}" ]; then
  for name in $ONLY; do
    case " $(echo $tests) " in *" $name "*) ;; *) echo "FAIL $name (no such case)"; echo "0 passed, 1 failed"; exit 1 ;; esac
  done
  tests=$ONLY
fi

# Leave out the cases named in SKIP, which run under a target of their own
if [ -n "${SKIP:-}" ]; then
  tests=$(for name in $tests; do case " $SKIP " in *" $name "*) ;; *) echo "$name" ;; esac; done)
  echo "left out: $SKIP"
fi
echo "directed tests: $(echo $tests | wc -w), $jobs at a time"
if [ -z "$tests" ]; then
  echo "no directed tests to run"
  echo "0 passed, 1 failed"
  exit 1
fi

# One process per test, each with the wall-clock limit, the long cases first. The log
# ends with the case's exit status.
{
  for name in $tests; do
    case "$long" in *" $name "*) echo "$name" ;; esac
  done
  for name in $tests; do
    case "$long" in *" $name "*) ;; *) echo "$name" ;; esac
  done
} | xargs -P "$jobs" -I NAME sh -c "poll=1; case '$long' in *' NAME '*) poll=0.2 ;; esac; $case_status run $dir/top-NAME.log $slot timeout $limit $bin $args --test NAME; code=\$?; echo \"\$(grep -E '^(PASS|FAIL) ' $dir/top-NAME.log || echo 'FAIL NAME (no result)'), exit status \$code\""

# Count results; a case passes only with its PASS line and exit status 0
passed=0
failed=0
timed_out=0
for name in $tests; do
  log=$dir/top-$name.log
  if grep -q "^PASS $name " "$log" && $case_status passed "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "--- $name"
    grep -E "FAIL|stopped|exit status" "$log" | head -n 20
    if $case_status timed-out "$log"; then
      timed_out=$((timed_out + 1))
      echo "$name reached the wall-clock limit of $limit s"
    fi
  fi
done

echo "directed tests took $(($(date +%s) - start)) s"
echo "$passed passed, $failed failed"

# Exit with status 2 after a time-out, which the test runner takes as a fault of the run,
# so that a time-out never passes for a known failure
[ "$timed_out" -eq 0 ] || exit 2
[ "$failed" -eq 0 ]
