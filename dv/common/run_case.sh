#!/bin/sh
# Case exit status

# Status of timeout when it stops a case at its wall-clock limit
limit_status=124

verb=$1
shift
case "$verb" in
  # Run one case into its log, end the log with the exit status and return it
  run)
    log=$1
    shift
    "$@" > "$log" 2>&1
    code=$?
    echo "exit status $code" >> "$log"
    exit $code
    ;;

  # Pass only when every log given ends with exit status 0
  passed)
    for log in "$@"; do
      [ "$(tail -n 1 "$log" 2>/dev/null)" = "exit status 0" ] || exit 1
    done
    exit 0
    ;;

  # Succeed when a log given ends with the status of a wall-clock time-out
  timed-out)
    for log in "$@"; do
      [ "$(tail -n 1 "$log" 2>/dev/null)" = "exit status $limit_status" ] && exit 0
    done
    exit 1
    ;;
esac

echo "run_case.sh: no verb $verb, use run, passed or timed-out" >&2
exit 2
