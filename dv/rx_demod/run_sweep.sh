#!/bin/sh
# Demodulator sweep in parallel shards

bin=$1
dir=$2
shards=$3
count=$4
seed=$5
args=$6

mkdir -p "$dir"
echo "demodulator sweep: $count frames, seed $seed, $shards shards"
start=$(date +%s)

# Start the shards
pids=""
k=0
while [ "$k" -lt "$shards" ]; do
  # shellcheck disable=SC2086
  $bin $args --sweep "$count" --seed "$seed" --shard "$k" "$shards" > "$dir/sweep-$k.log" 2>&1 &
  pids="$pids $!"
  k=$((k + 1))
done

# Collect each shard's summary as it ends
passed=0
failed=0
k=0
for pid in $pids; do
  wait "$pid"
  rc=$?
  log="$dir/sweep-$k.log"
  grep "FAIL" "$log"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  frames=$(grep -E 'frames clean of failures$' "$log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "shard $k: no summary (exit $rc), see $log"
    failed=$((failed + 1))
  else
    echo "shard $k: $frames, $summary (exit $rc)"
    passed=$((passed + ${summary%% passed*}))
    shard_failed=${summary#*, }
    failed=$((failed + ${shard_failed%% failed}))
    if [ "$rc" -ne 0 ] && [ "${shard_failed%% failed}" -eq 0 ]; then
      failed=$((failed + 1))
    fi
  fi
  k=$((k + 1))
done

echo "run time $(($(date +%s) - start)) s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
