#!/bin/sh
# Receiver link figures and curves from several shards, summed against their targets

kind=$1
bin=$2
dir=$3
jobs=$4
shards=$5
args=$6
shift 6

case "$kind" in
  link)
    beacons=$1
    edge=$2
    two_path=$3
    noise=$4
    long=${5:-0}
    options="--beacons $beacons --edge $edge --long $long --two-path $two_path --noise $noise"

    # A long-preamble beacon takes the time of about four short ones
    items=$((beacons + 2 * edge + 4 * long + two_path))
    windows=$noise
    echo "link: $beacons beacons at 8 dB, $edge at +40 and $edge at -40 ppm in the 512-chip 124.8 MHz mode," \
      "$long with 1,024-symbol preambles at 8 dB in that mode with SFD bytes of distance 3 or more," \
      "$two_path two-path beacons at 10 dB with the first path at 0.5 of the later one, $noise noise-only windows," \
      "$shards shards, $jobs at a time"
    ;;
  curves)
    beacons=$1
    points=$2
    options="--curve $points --beacons $beacons"
    items=$((beacons * $(echo "$points" | tr ',' ' ' | wc -w)))
    windows=0
    echo "curves: $beacons beacons at each Eb/N0 of $points dB, $shards shards, $jobs at a time"
    ;;
  *)
    echo "unknown run $kind"
    echo "0 passed, 1 failed"
    exit 1
    ;;
esac

if [ "$shards" -lt 1 ]; then
  echo "no shards to run"
  echo "0 passed, 1 failed"
  exit 1
fi

# Bound each shard by its share of the longest beacons and windows, so that a hang ends
watchdog=$(((600000 * items + 60000 * windows) / shards + 2000000))

# One process per shard, its exit status at the end of its log. With SUMMARY set, the logs of an
# earlier or unfinished run are summed instead, and its unfinished shards fail.
case_status="sh $(dirname "$0")/../common/run_case.sh"
start=$(date +%s)
if [ -z "${SUMMARY:-}" ]; then
  rm -f "$dir/$kind"-*.log
  seq 0 $((shards - 1)) | xargs -P "$jobs" -I SHARD sh -c \
    "$case_status run $dir/$kind-SHARD.log $bin $args --link $options --shard SHARD --shards $shards --watchdog $watchdog; \
     echo \"shard SHARD: exit status \$?, \$(grep -E '^(PASS|FAIL) ' $dir/$kind-SHARD.log || echo 'no result')\""
else
  echo "summing the logs in $dir of a run already made"
fi
elapsed=$(($(date +%s) - start))

# A shard without its closing line, its PASS line or exit status 0 fails the run
missing=0
for shard in $(seq 0 $((shards - 1))); do
  log=$dir/$kind-$shard.log
  if ! grep -q "^LINK done " "$log" 2>/dev/null || ! grep -q "^PASS " "$log" || ! $case_status passed "$log"; then
    missing=$((missing + 1))
    echo "--- shard $shard did not report cleanly"
    grep -E "FAIL|stopped|exit status" "$log" 2>/dev/null | head -n 20
  fi
done

if [ "$kind" = link ]; then
  cat "$dir"/link-*.log | awk -v missing="$missing" -v shards="$shards" -v elapsed="$elapsed" \
    -v want_awgn="$beacons" -v want_edge="$((2 * edge))" -v want_long="$long" -v want_two="$two_path" \
    -v want_noise="$noise" '
    function abs(x) { return x < 0 ? -x : x }
    function rate(a, b) { return b > 0 ? a / b : 0 }

    # Count one beacon under group k
    function tally(k) {
      n[k]++; tsec[k] += $11
      if (!good) e[k]++
      if (status == "OK") { r[k]++; if (abs($9) <= 64) w[k]++ }
      if (status == "TIMEOUT" || status == "SFD_TIMEOUT") before[k]++
      else if (!good && (status == "OK" || status == "PHR_ERROR" || status == "CRC_ERROR")) after[k]++
      else if (!good) other[k]++
      if (status == "PHR_ERROR") phr[k]++
      if ((status == "OK" || status == "CRC_ERROR") && NF >= 14 && $14 != $13) length_wrong[k]++
      if ($8 != "-") {
        locked[k]++; acq_sum[k] += $8
        if (!(k in acq_max) || $8 + 0 > acq_max[k]) acq_max[k] = $8 + 0
      }
      if (NF >= 17) outcome[k, $17]++
    }
    function outcome_text(k) {
      return sprintf("SFD right %d, early %d, late %d, missed %d, declared lost %d, never locked %d", \
        outcome[k, 0], outcome[k, 1], outcome[k, 2], outcome[k, 3], outcome[k, 4], outcome[k, 5])
    }
    function lock_text(k) {
      if (locked[k] == 0) return "no window locked"
      return sprintf("lock %.1f symbols on average and %.1f at most over %d locked", acq_sum[k] / locked[k], acq_max[k], locked[k])
    }
    BEGIN {
      name[0] = "512 chips 62.4 MHz"; name[1] = "512 chips 124.8 MHz"
      name[2] = "128 chips 62.4 MHz"; name[3] = "128 chips 124.8 MHz"
      limit = 2000
    }
    /^BEACON / {
      set = $2; mode = $4; status = $6; good = status == "OK" && $7 == 1
      sign = $5 > 0 ? "+40" : "-40"
      key = set == "edge" ? sign : mode
      tally(set); tally(set SUBSEP key)
      if (NF >= 17) { tally(set SUBSEP "d" $16); tally(set SUBSEP "d" $16 SUBSEP mode) }
      if (status == "OK") {
        fix[set] += $12; if ($12 > 0) fixed[set]++; if ($12 > fix_max[set]) fix_max[set] = $12
      }
      if ($10 != "-") {
        gaps++
        if (gaps == 1 || $10 + 0 > gap_max) gap_max = $10 + 0
        if ($10 + 0 > limit) late++
      }
    }
    /^NOISE / { nw++; tn += $5; if ($4 != "TIMEOUT") { no++; printf "noise window %s ended %s\n", $2, $4 } }
    /^SET / { sec[$2] += $4; cyc[$2] += $5; all_sec += $4; all_cyc += $5 }
    /^LINK done / { reported++ }
    /^  FAIL / { bench_fail++ }
    END {
      # AWGN set over all modes and per mode
      if (want_awgn > 0) {
        printf "AWGN 8 dB: %d beacons, %d frame errors, frame-error rate %.4f (target 0.01 at most), %.0f s\n", \
          n["awgn"], e["awgn"], rate(e["awgn"], n["awgn"]), tsec["awgn"]
        printf "AWGN 8 dB: %d of %d received timestamps within two samples, %.4f (target 0.99 at least)\n", \
          w["awgn"], r["awgn"], rate(w["awgn"], r["awgn"])
        for (m = 0; m < 4; m++)
          printf "  %s: %d beacons, %d frame errors (%.4f), %d of %d timestamps within two samples, lost %d before the SFD and %d after, %.0f s\n", \
            name[m], n["awgn", m], e["awgn", m], rate(e["awgn", m], n["awgn", m]), w["awgn", m], r["awgn", m], \
            before["awgn", m], after["awgn", m], tsec["awgn", m]

        # Per SFD distance over every mode, then in each mode
        for (d = 1; d <= 4; d++) {
          k = "awgn" SUBSEP "d" d
          printf "  SFD distance %d: %d beacons, %d frame errors (%.4f), %s\n", d, n[k], e[k], rate(e[k], n[k]), outcome_text(k)
          for (m = 0; m < 4; m++) {
            k = "awgn" SUBSEP "d" d SUBSEP m
            if (n[k] > 0)
              printf "    %s: %d beacons, %d frame errors (%.4f), %s\n", name[m], n[k], e[k], rate(e[k], n[k]), outcome_text(k)
          }
        }
      }

      # Edge mode at the offset limits
      for (s = 0; s < 2 && want_edge > 0; s++) {
        k = s ? "-40" : "+40"
        printf "512 chips 124.8 MHz at %s ppm: %d beacons, %d frame errors (%.4f), lost %d before the SFD (%.4f) and %d after (%.4f)", \
          k, n["edge", k], e["edge", k], rate(e["edge", k], n["edge", k]), before["edge", k], \
          rate(before["edge", k], n["edge", k]), after["edge", k], rate(after["edge", k], n["edge", k])
        if (other["edge", k] > 0) printf ", %d other", other["edge", k]
        printf ", %.0f s\n", tsec["edge", k]
        if (locked["edge", k] > 0)
          printf "  %s ppm: lock %.1f symbols after the first preamble symbol in the window on average, %.1f at most, over %d locked; %d of %d timestamps within two samples\n", \
            k, acq_sum["edge", k] / locked["edge", k], acq_max["edge", k], locked["edge", k], w["edge", k], r["edge", k]
        else if (n["edge", k] > 0)
          printf "  %s ppm: no window locked, so no acquisition time\n", k
      }

      # Long preambles in the edge mode, with the SFD outcomes that share the frame-error target
      if (want_long > 0) {
        printf "1,024-symbol preamble 8 dB, 512 chips 124.8 MHz: %d beacons, %d frame errors, frame-error rate %.4f (target 0.01 at most), %.0f s\n", \
          n["long"], e["long"], rate(e["long"], n["long"]), tsec["long"]
        printf "1,024-symbol preamble 8 dB: %d of %d received timestamps within two samples, %.4f (target 0.99 at least), %s\n", \
          w["long"], r["long"], rate(w["long"], r["long"]), lock_text("long")
        long_missed = outcome["long", 2] + outcome["long", 3] + outcome["long", 5]
        printf "1,024-symbol preamble 8 dB: missed or misplaced %d (%.4f, target 0.003 at most), early %d (%.4f, target 0.003 at most), declared lost %d (%.4f, target 0.002 at most); %s\n", \
          long_missed, rate(long_missed, n["long"]), outcome["long", 1], rate(outcome["long", 1], n["long"]), \
          outcome["long", 4], rate(outcome["long", 4], n["long"]), outcome_text("long")
        for (d = 3; d <= 4; d++) {
          k = "long" SUBSEP "d" d
          printf "  SFD distance %d: %d beacons, %d frame errors, %s\n", d, n[k], e[k], outcome_text(k)
        }
      }

      if (want_two > 0)
        printf "two-path 10 dB: %d beacons, %d frame errors, frame-error rate %.4f (target 0.01 at most), %d of %d timestamps within two samples of the first path (%.4f, target 0.99 at least), %.0f s\n", \
          n["two_path"], e["two_path"], rate(e["two_path"], n["two_path"]), w["two_path"], r["two_path"], \
          rate(w["two_path"], r["two_path"]), tsec["two_path"]
      if (want_noise > 0)
        printf "noise only: %d windows, %d records other than TIMEOUT (target 0), %.0f s\n", nw, no, tn

      # The record holds one RS count for the PHR and payload together, so only whole-PHR outcomes are told apart
      split("awgn edge long two_path", kinds, " ")
      for (i = 1; i <= 4; i++) {
        if (n[kinds[i]] == 0) continue
        printf "RS corrections in the received %s beacons: %d in all, %d beacons with any, %d at most in one\n", \
          kinds[i], fix[kinds[i]], fixed[kinds[i]], fix_max[kinds[i]]
        printf "PHR in the %s beacons: %d PHR_ERROR records, %d decoded records with a PSDU length other than the one sent\n", \
          kinds[i], phr[kinds[i]], length_wrong[kinds[i]]
      }
      print "PHR symbol errors: not told apart, as the record counts the RS corrections of the PHR and the payload together"
      printf "record: %d windows ran to the decoders, the latest ended %d cycles after the ADC word of the last chip, %d later than %d\n", \
        gaps, gap_max, late, limit
      printf "run time: %d s wall, %.0f s of shard time, %.0f cycles, %.0f cycles a second a shard\n", \
        elapsed, all_sec, all_cyc, rate(all_cyc, all_sec)
      split("awgn edge long two_path noise", sets, " ")
      for (i = 1; i <= 5; i++)
        printf "  %s: %.0f s of shard time, %.0f cycles\n", sets[i], sec[sets[i]], cyc[sets[i]]

      # Targets of the sets asked for, each failed where it could not be judged
      passed = 0; failed = 0
      if (want_awgn > 0) {
        if (n["awgn"] == want_awgn && rate(e["awgn"], n["awgn"]) <= 0.01) passed++; else { failed++; print "missed: AWGN frame-error rate" }
        if (r["awgn"] > 0 && rate(w["awgn"], r["awgn"]) >= 0.99) passed++; else { failed++; print "missed: AWGN timestamps" }
      }
      if (want_long > 0) {
        if (n["long"] == want_long && rate(e["long"], n["long"]) <= 0.01) passed++; else { failed++; print "missed: 1,024-symbol preamble frame-error rate" }
        if (r["long"] > 0 && rate(w["long"], r["long"]) >= 0.99) passed++; else { failed++; print "missed: 1,024-symbol preamble timestamps" }
        if (rate(long_missed, n["long"]) <= 0.003) passed++; else { failed++; print "missed: 1,024-symbol preamble SFD missed or misplaced" }
        if (rate(outcome["long", 1], n["long"]) <= 0.003) passed++; else { failed++; print "missed: 1,024-symbol preamble SFD early" }
        if (rate(outcome["long", 4], n["long"]) <= 0.002) passed++; else { failed++; print "missed: 1,024-symbol preamble declared lost" }
      }
      if (want_two > 0) {
        if (n["two_path"] == want_two && rate(e["two_path"], n["two_path"]) <= 0.01) passed++; else { failed++; print "missed: two-path frame-error rate" }
        if (r["two_path"] > 0 && rate(w["two_path"], r["two_path"]) >= 0.99) passed++; else { failed++; print "missed: two-path first-path timestamps" }
      }
      if (want_noise > 0) {
        if (nw == want_noise && no == 0) passed++; else { failed++; print "missed: noise-only windows" }
      }
      if (gaps > 0 && late == 0) passed++; else { failed++; print "missed: record within " limit " cycles of the last chip" }
      if (n["edge"] != want_edge) { failed++; print "missed: edge beacons not all run" }
      if (missing > 0 || bench_fail > 0 || reported != shards) {
        failed++
        printf "missed: %d of %d shards reported, %d bench failures\n", reported, shards, bench_fail
      } else passed++
      printf "%d passed, %d failed\n", passed, failed
      exit failed > 0
    }'
  exit $?
fi

# Curves: one row per Eb/N0 point, all modes together, and per mode in the text table
cat "$dir"/curves-*.log | awk -v missing="$missing" -v shards="$shards" -v elapsed="$elapsed" \
  -v want_points="$points" -v want_beacons="$beacons" -v text="$dir/rx_curves.txt" -v rst="$dir/rx_curves.rst" '
  function abs(x) { return x < 0 ? -x : x }
  function rate(a, b) { return b > 0 ? a / b : 0 }
  function share(a, b, form) { return b > 0 ? sprintf(form, a / b) : "-" }
  function row(label, k) {
    return sprintf("%-26s %7d %7d %8.4f %9s %9s %8s %8.0f", label, n[k], e[k], rate(e[k], n[k]), \
      share(one[k], r[k], "%.4f"), share(two[k], r[k], "%.4f"), r[k] > 0 ? sprintf("%.1f", sqrt(sq[k] / r[k])) : "-", tsec[k])
  }
  BEGIN {
    name[0] = "512 chips 62.4 MHz"; name[1] = "512 chips 124.8 MHz"
    name[2] = "128 chips 62.4 MHz"; name[3] = "128 chips 124.8 MHz"
  }
  /^BEACON curve / {
    p = $3 + 0; m = $4; good = $6 == "OK" && $7 == 1
    if (!(p in seen)) { seen[p] = 1; points[++count] = p }
    n[p]++; n[p, m]++; tsec[p] += $11; tsec[p, m] += $11
    if (!good) { e[p]++; e[p, m]++ }
    if ($6 == "OK") {
      r[p]++; r[p, m]++; sq[p] += $9 * $9; sq[p, m] += $9 * $9
      if (abs($9) <= 32) { one[p]++; one[p, m]++ }
      if (abs($9) <= 64) { two[p]++; two[p, m]++ }
    }
  }
  /^SET / { all_sec += $4; all_cyc += $5 }
  /^LINK done / { reported++ }
  /^  FAIL / { bench_fail++ }
  END {
    # Points in rising order
    for (i = 1; i <= count; i++)
      for (j = i + 1; j <= count; j++)
        if (points[j] < points[i]) { t = points[i]; points[i] = points[j]; points[j] = t }

    header = sprintf("%-26s %7s %7s %8s %9s %9s %8s %8s", "Eb/N0, mode", "beacons", "errors", "FER", "1 sample", "2 samples", "rms", "seconds")
    print header; print header > text
    for (i = 1; i <= count; i++) {
      p = points[i]
      line = row(sprintf("%.1f dB", p), p); print line; print line > text
      for (m = 0; m < 4; m++) {
        line = row(sprintf("  %s", name[m]), p SUBSEP m); print line > text
      }
    }
    print "Timestamps within one and two samples are shares of the received beacons, rms in units of 1/16 DAC sample," > text
    print "seconds of shard time." > text

    print ".. list-table::" > rst
    print "   :header-rows: 1" > rst
    print "" > rst
    print "   * - Eb/N0 (dB)\n     - Beacons\n     - Frame-error rate\n     - Timestamps within one sample\n     - Timestamps within two samples\n     - Timestamp error rms (units)" > rst
    for (i = 1; i <= count; i++) {
      p = points[i]
      rms = r[p] > 0 ? sprintf("%.1f", sqrt(sq[p] / r[p])) : "-"
      printf("   * - %g\n     - %d\n     - %.3f (%d)\n     - %s\n     - %s\n     - %s\n", p, n[p], \
        rate(e[p], n[p]), e[p], share(one[p], r[p], "%.3f"), share(two[p], r[p], "%.3f"), rms) > rst
    }
    printf "tables written to %s and %s\n", text, rst
    printf "run time: %d s wall, %.0f s of shard time, %.0f cycles, %.0f cycles a second a shard\n", \
      elapsed, all_sec, all_cyc, rate(all_cyc, all_sec)

    # Shards count as the tests of this run, and so do every requested point run in full and
    # a run without bench failures
    failed = missing
    passed = shards - missing
    wanted = split(want_points, request, ",")
    for (i = 1; i <= wanted; i++) {
      p = request[i] + 0
      if (n[p] == want_beacons) passed++
      else { failed++; printf "missed: %g dB ran %d of %d beacons\n", p, n[p], want_beacons }
    }
    if (count != wanted) { failed++; printf "missed: %d points ran, %d requested\n", count, wanted }
    if (bench_fail > 0) { failed++; printf "missed: %d bench failures\n", bench_fail } else passed++
    printf "%d passed, %d failed\n", passed, failed
    exit failed > 0
  }'
