#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/formal
mkdir -p "$work"

tasks=(
  "sq_forward cover"
  "sq_forward bmc"
  "drain cover"
  "drain bmc"
)
seeds=(1 2 3)
cycles=200000

# A run named in FORMAL_KNOWN_FAILURES is reported with its status but does
# not fail the target.
known=" ${FORMAL_KNOWN_FAILURES:-} "
failed=0
summary=()

report() {
  summary+=("$(printf '%-28s %-12s %6ss' "$1" "$2" "$3")")
}

# PROOFS
# The four runs are independent and single-threaded, so they run side by side.
for entry in "${tasks[@]}"; do
  read -r file task <<<"$entry"
  name=${file}_${task}
  rm -rf "${work:?}/$name" "$work/$name.elapsed"
  (
    start=$(date +%s)
    cd "$root/formal" && sby -f -d "$work/$name" "$file.sby" "$task" >"$work/$name.log" 2>&1
    echo $(($(date +%s) - start)) >"$work/$name.elapsed"
  ) &
done
wait

for entry in "${tasks[@]}"; do
  read -r file task <<<"$entry"
  name=${file}_${task}
  status=$(awk '{print $1}' "$work/$name/status" 2>/dev/null || true)
  elapsed=$(cat "$work/$name.elapsed" 2>/dev/null || echo "?")
  [ -n "$status" ] || status=ERROR
  if [ "$status" != PASS ]; then
    if [[ $known == *" $name "* ]]; then
      status="$status(known)"
    else
      failed=1
    fi
  fi
  report "$name" "$status" "$elapsed"
done

# SIMULATION
build_sim() {
  local top=$1 define=$2
  shift 2
  verilator --cc --exe --build -j 2 --assert -O2 --x-assign unique --x-initial unique \
    --top-module "$top" -Mdir "$work/vl_$top" -CFLAGS "-D$define" \
    "$@" "$root/formal/sim_main.cpp" >"$work/vl_$top.log" 2>&1
}

sims=(
  "mfl_sq_forward_check TOP_FORWARD rtl/mfl_pkg.sv rtl/mfl_store_forward.sv rtl/mfl_store_queue.sv formal/mfl_sq_driver.sv formal/mfl_sq_forward_check.sv"
  "mfl_drain_check TOP_DRAIN rtl/mfl_pkg.sv rtl/mfl_store_forward.sv rtl/mfl_store_queue.sv rtl/mfl_store_buffer.sv formal/mfl_sq_driver.sv formal/mfl_drain_check.sv"
)

for entry in "${sims[@]}"; do
  read -r top define sources <<<"$entry"
  start=$(date +%s)
  status=PASS
  files=()
  for source in $sources; do
    files+=("$root/$source")
  done
  if ! build_sim "$top" "$define" "${files[@]}"; then
    status=BUILD_ERROR
  else
    for seed in "${seeds[@]}"; do
      if ! "$work/vl_$top/V$top" "+seed=$seed" "+cycles=$cycles" >"$work/vl_$top.seed$seed.log" 2>&1; then
        status="FAIL(seed $seed)"
        break
      fi
    done
  fi
  elapsed=$(($(date +%s) - start))
  name=verilator_${top#mfl_}
  if [ "$status" != PASS ]; then
    if [[ $known == *" $name "* ]]; then
      status="$status(known)"
    else
      failed=1
    fi
  fi
  report "$name" "$status" "$elapsed"
done

printf '%s\n' "${summary[@]}"
exit $failed
