#!/bin/sh
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${MODEL_OUT:-$root/build/model}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-0}
status=0
mkdir -p "$out"

# check NAME SOURCE [EXPECTED]: without EXPECTED the run must find no error,
# miss no cover and finish within the limit. With it, the run must stop on
# that message.
check() {
  name=$1
  src=$2
  expect=${3:-}
  if ! rumur --quiet --deadlock-detection stuck --threads "$threads" "$src" --output "$out/$name.c" ||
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

# variant MODEL EXPECTED CONSTANT=VALUE...: flip protocol choices in a copy.
# An empty EXPECTED checks the copy like a model as written.
variant() {
  model=$1
  expect=$2
  shift 2
  name=$model
  cp "$root/model/$model.m" "$out/variant.m"
  for flip in "$@"; do
    constant=${flip%%=*}
    name=${name}_$constant
    sed "s/^  $constant: [a-z0-9]*;/  $constant: ${flip#*=};/" "$out/variant.m" > "$out/flipped.m"
    if cmp -s "$out/variant.m" "$out/flipped.m"; then
      echo "$model $constant: FAIL, constant not found"
      status=1
      return
    fi
    mv "$out/flipped.m" "$out/variant.m"
  done
  mv "$out/variant.m" "$out/$name.m"
  check "$name" "$out/$name.m" "$expect"
}

check channels "$root/model/channels.m"
check controller "$root/model/controller.m"
variant controller '' PREFETCH_SCOPE=true
check tlb_fill "$root/model/tlb_fill.m"
variant tlb_fill '' WALKS=1
check tlb_ring "$root/model/tlb_ring.m"

if [ "${1:-}" = "--counterexamples" ]; then
  variant channels 'deadlock' CSB_IN_ORDER=true HOLD_ACK_FOR_ALL=true
  variant channels 'a probe took the line granted to the CSB head' HOLD_ACK_FOR_HEAD=false
  variant channels 'grant carries a stale value' WB_BEFORE_LATER_READ=false
  variant channels 'liveness property "every operation can finish" violated' LR_YIELDS_TO_PROBE=false
  variant channels 'dataless Grant after the copy was lost' UPGRADE_DATA_IF_LOST=false
  variant channels 'dataless Grant after the copy was lost' UPGRADE_RESERVES_WAY=false
  variant controller 'load returned a stale value' STATE_AFTER_TAG=1
  variant controller 'no progress once new work stops' BUSY_UNTIL_FILL=false
  variant controller 'no progress once new work stops' PREFETCH_SCOPE=true PREFETCH_ACK_AT_FILL=false
  variant controller 'one MSHR per line\|request for a line whose grant is not acknowledged' \
    PREFETCH_SCOPE=true PREFETCH_FREE=1 PREFETCH_CHECKS_OWED=false
  variant tlb_fill 'is used after its L1 compare' STOP_NEW_MISSES=false
  variant tlb_fill 'is used after its L1 compare' WALKER_MARKS=false TABLE_MARKS=false
  variant tlb_fill 'is used after its L1 compare' WAIT_FOR_IDLE=false MARK_PIPELINE=false
  variant tlb_fill 'every accepted miss gets its fill' WAITERS_AT_FILL=false
  variant tlb_fill 'every accepted miss gets its fill' RETRY_WHEN_FULL=false WALKS=1
  variant tlb_ring 'deadlock' RESET_PASSES=false
  variant tlb_ring 'INVAL seen twice' RESET_REMOVES_OWN=false
  variant tlb_ring 'a parked SYNC waits for no more INVALs than are outstanding' RESET_RELEASES=false
  variant tlb_ring 'broadcast started while an earlier one is on the ring' BUSY_KEPT_IN_RESET=false
  variant tlb_ring 'fence done before every other core drained' DRAIN_AFTER_APPLY=false
  variant tlb_ring 'fence done before every node applied it' DONE_AFTER_LOCAL=false
  variant tlb_ring 'injection starved behind through traffic' THROUGH_FIRST=true
  variant tlb_ring 'deadlock' DRAIN_WAITS_FOR_FENCE=true
  variant tlb_ring 'deadlock' CAP=1
fi

exit $status
