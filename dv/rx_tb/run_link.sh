#!/bin/sh
# Receiver link figures from several shards, summed against the plan's targets

bin=$1
dir=$2
jobs=$3
shards=$4
beacons=$5
two_path=$6
noise=$7
args=$8

start=$(date +%s)
echo "link: $beacons beacons at 8 dB, $two_path two-path beacons at 10 dB, $noise noise-only windows, $shards shards"

# One process per shard
seq 0 $((shards - 1)) | xargs -P "$jobs" -I SHARD sh -c \
  "$bin $args --link --shard SHARD --shards $shards --beacons $beacons --two-path $two_path --noise $noise \
   --watchdog 4000000000 > $dir/link-SHARD.log 2>&1; echo \"shard SHARD: \$(tail -n 1 $dir/link-SHARD.log)\""

# Sum the shards; a shard without its figures line fails the run
missing=0
for shard in $(seq 0 $((shards - 1))); do
  grep -q "^LINK " "$dir/link-$shard.log" || { missing=$((missing + 1)); echo "shard $shard gave no figures"; }
done
cat "$dir"/link-*.log | awk -v missing="$missing" -v elapsed="$(($(date +%s) - start))" '
  /^LINK / { af += $3; ae += $4; ar += $5; aw += $6; tf += $8; te += $9; nf += $11; no += $12; cycles += $16 }
  /^FAIL link/ { bench_failed++ }
  END {
    passed = 0; failed = 0
    fer = af ? ae / af : 1; share = ar ? aw / ar : 0; tfer = tf ? te / tf : 1
    printf "AWGN 8 dB: %d frames, %d errors, frame-error rate %.4f (target 0.01 at most)\n", af, ae, fer
    printf "AWGN 8 dB: %d of %d timestamps within two samples, %.4f (target 0.99 at least)\n", aw, ar, share
    printf "two-path 10 dB: %d frames, %d errors, frame-error rate %.4f (target 0.01 at most)\n", tf, te, tfer
    printf "noise only: %d windows, %d records other than TIMEOUT (target 0)\n", nf, no
    printf "link run: %d s wall time, %d cycles simulated\n", elapsed, cycles
    if (af > 0 && fer <= 0.01) passed++; else failed++
    if (ar > 0 && share >= 0.99) passed++; else failed++
    if (tf > 0 && tfer <= 0.01) passed++; else failed++
    if (nf > 0 && no == 0) passed++; else failed++
    if (bench_failed > 0 || missing > 0) { printf "%d shards with bench failures, %d without figures\n", bench_failed, missing; failed++ }
    printf "%d passed, %d failed\n", passed, failed
    exit failed > 0
  }'
