#!/usr/bin/env bash
# usage: dv/run_test.sh NAME -- COMMAND...
set -u
name=$1
shift
[ "${1:-}" = "--" ] && shift
root=$(cd "$(dirname "$0")/.." && pwd)
logdir=${LOG_DIR:-$root/build/logs}
mkdir -p "$logdir"
log=$logdir/$name.log

# a run that stops advancing simulation time starves every watchdog inside the simulation, so a
# wall-clock limit ends it
limit=${TEST_TIME_LIMIT:-3600}
start=$(date +%s)
timeout -k 30 "$limit" "$@" >"$log" 2>&1
rc=$?
secs=$(( $(date +%s) - start ))
if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
  echo "FAIL $name: no end after $limit s of wall-clock time" >>"$log"
fi

# a run that printed an error or failed assertion fails even with exit 0
if [ $rc -eq 0 ] && grep -Eq '^(FAIL|FATAL)|%Error|Assertion failed' "$log"; then
  rc=1
fi

known=no
if [ -f "$root/dv/known_issues.list" ] && grep -Eq "^$name([[:space:]]|$)" "$root/dv/known_issues.list"; then
  known=yes
fi

if [ $rc -eq 0 ]; then
  [ $known = yes ] && echo "TEST $name XPASS ${secs} s" || echo "TEST $name PASS ${secs} s"
  exit 0
fi
if [ $known = yes ]; then
  echo "TEST $name XFAIL ${secs} s"
  exit 0
fi
echo "TEST $name FAIL ${secs} s"
tail -n 20 "$log" | sed 's/^/  | /'
exit 1
