#!/bin/sh
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${MODEL_OUT:-$root/build/model}
limit=${MODEL_TIME_LIMIT:-300}
status=0
mkdir -p "$out"

# check NAME SOURCE [EXPECTED]: without EXPECTED the run must find no error,
# miss no cover and finish within the limit. With it, the run must stop on
# that message.
check() {
  name=$1
  src=$2
  expect=${3:-}
  if ! rumur --quiet --deadlock-detection stuck "$src" --output "$out/$name.c" ||
     ! gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "$name: FAIL, does not build"
    status=1
    return
  fi
  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  took=$(($(date +%s) - start))
  states=$(grep -a -o '[0-9]* states, [0-9]* rules fired' "$out/$name.log" | tail -n 1)
  if [ $rc -eq 124 ]; then
    echo "$name: FAIL, over ${limit} s"
    status=1
  elif [ -z "$expect" ]; then
    if [ $rc -eq 0 ] && grep -a -q 'No error found' "$out/$name.log"; then
      echo "$name: pass, $states, ${took} s"
    else
      echo "$name: FAIL, see $out/$name.log"
      status=1
    fi
  elif grep -a -q "$expect" "$out/$name.log"; then
    echo "$name: counterexample as expected ($expect), ${took} s"
  else
    echo "$name: FAIL, expected counterexample '$expect' not found"
    status=1
  fi
}

# variant MODEL CONSTANT VALUE EXPECTED: flip one protocol choice in a copy.
variant() {
  sed "s/^  $2: [a-z0-9]*;/  $2: $3;/" "$root/model/$1.m" > "$out/$1_$2.m"
  if cmp -s "$root/model/$1.m" "$out/$1_$2.m"; then
    echo "$1 $2: FAIL, constant not found"
    status=1
    return
  fi
  check "$1_$2" "$out/$1_$2.m" "$4"
}

check channels "$root/model/channels.m"
check controller "$root/model/controller.m"

if [ "${1:-}" = "--counterexamples" ]; then
  variant channels CSB_IN_ORDER true 'deadlock'
  variant channels LR_YIELDS_TO_PROBE false 'liveness property "every operation can finish" violated'
  variant channels UPGRADE_DATA_IF_LOST false 'dataless Grant after the copy was lost'
  variant channels UPGRADE_RESERVES_WAY false 'dataless Grant after the copy was lost'
  variant controller STATE_AFTER_TAG 1 'load returned a stale value'
  variant controller BUSY_UNTIL_FILL false 'no progress once new work stops'
fi

exit $status
