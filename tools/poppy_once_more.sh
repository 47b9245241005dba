#!/bin/bash
# Runs a Poppy command, and once more from the start if it reports an internal fault. After
# such a fault Poppy starts anew at a lower level by itself and then runs many times slower
# (a 90 s test took 978 s, others ran past their time-out), so the first run is stopped
# there and only the second run's output and exit status are kept.
FAULT="behind an internal fault"

for attempt in 1 2; do
  log=$(mktemp)
  "$@" > "$log" 2>&1 &
  pid=$!
  fault=0
  while kill -0 "$pid" 2> /dev/null; do
    if [ "$attempt" = 1 ] && grep -q "$FAULT" "$log"; then
      fault=1
      pkill -TERM -P "$pid" 2> /dev/null
      kill -TERM "$pid" 2> /dev/null
      break
    fi
    sleep 1
  done
  wait "$pid"
  rc=$?
  if [ "$fault" = 1 ]; then
    grep "$FAULT" "$log" | head -1
    echo "poppy_once_more: internal fault in the first run, which was stopped; running again"
    rm -f "$log"
    continue
  fi
  cat "$log"
  rm -f "$log"
  exit "$rc"
done
