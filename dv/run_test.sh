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

"$@" >"$log" 2>&1
rc=$?

# a run that printed an error or failed assertion fails even with exit 0
if [ $rc -eq 0 ] && grep -Eq '^(FAIL|FATAL)|%Error|Assertion failed' "$log"; then
  rc=1
fi

known=no
if [ -f "$root/dv/known_issues.list" ] && grep -Eq "^$name([[:space:]]|$)" "$root/dv/known_issues.list"; then
  known=yes
fi

if [ $rc -eq 0 ]; then
  [ $known = yes ] && echo "TEST $name XPASS" || echo "TEST $name PASS"
  exit 0
fi
if [ $known = yes ]; then
  echo "TEST $name XFAIL"
  exit 0
fi
echo "TEST $name FAIL"
tail -n 20 "$log" | sed 's/^/  | /'
exit 1
