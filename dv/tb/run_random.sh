#!/bin/sh
# Random schedules over several seeds in parallel

bin=$1
dir=$2
jobs=$3
frames=$4
args=$5
shift 5

start=$(date +%s)
case_status="sh $(dirname "$0")/../common/run_case.sh"

# Stop a seed only where it hangs, short of CI's own limit of two hours, so that the hang is
# named. The longest seed takes under a minute under a full CI load.
limit=5400

# Take a shared slot for each seed where the caller set them up. Seeds are the
# longest cases, so they ask for a free slot more often than the others.
slot=
[ -n "${AL_SLOTS:-}" ] && slot="python3 $(dirname "$0")/../slots.py --poll 0.2 --"

echo "random schedules: seeds $*, $frames frames each, $jobs at a time"
if [ $# -eq 0 ]; then
  echo "no seeds to run"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run every seed with the wall-clock limit, its exit status at the end of its log
for seed in "$@"; do
  echo "$seed"
done | xargs -P "$jobs" -I SEED sh -c "$case_status run $dir/random-SEED.log $slot timeout $limit $bin $args +verilator+seed+SEED --random --seed SEED --frames $frames; echo \"seed SEED finished with exit status \$?\""

# Add up the per-seed results; a log without its summary, or a seed that ran no frame or
# did not exit with status 0, counts as failed
passed=0
failed=0
timed_out=0
for seed in "$@"; do
  log=$dir/random-$seed.log
  grep -E "FAIL|stopped|frames," "$log" | tail -n 12
  if $case_status timed-out "$log"; then
    timed_out=$((timed_out + 1))
    echo "seed $seed reached the wall-clock limit of $limit s"
  fi
  line=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "seed $seed: no summary in $log"
    failed=$((failed + frames))
    continue
  fi
  p=${line%% passed*}
  f=${line#*, }
  f=${f%% failed*}
  status=$(tail -n 1 "$log")
  if [ $((p + f)) -eq 0 ] || { [ "$f" -eq 0 ] && ! $case_status passed "$log"; }; then
    echo "seed $seed: $line, $status"
    f=$((f + 1))
  fi
  passed=$((passed + p))
  failed=$((failed + f))
done

# Resets over all seeds; a run in which none came up fails
resets=0
for seed in "$@"; do
  n=$(grep -E "^  [0-9]+ batches, .* [0-9]+ resets$" "$dir/random-$seed.log" | tail -n 1 | sed -E 's/.* ([0-9]+) resets$/\1/')
  resets=$((resets + ${n:-0}))
done
echo "resets over all seeds: $resets"
if [ "$resets" -eq 0 ]; then
  echo "FAIL no reset came up in the random schedules"
  failed=$((failed + 1))
fi

# Lane and phase cells over all seeds
cells=$(for seed in "$@"; do grep "^cells:" "$dir/random-$seed.log" | cut -d: -f2; done | tr ' ' '\n' | grep -v '^$' | sort -u | wc -l)
echo "lane and phase cells covered over all seeds: $cells of 80"

echo "random schedules took $(($(date +%s) - start)) s"
echo "$passed passed, $failed failed"

# Exit with status 2 after a time-out, which the test runner takes as a fault of the run,
# so that a time-out never passes for a known failure
[ "$timed_out" -eq 0 ] || exit 2
[ "$failed" -eq 0 ]
