#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/formal
mkdir -p "$work"

# The drain proof is split in five, each proving its own invariants and
# assuming those of the runs named before it: prove_queue and prove_buffer
# stand alone, prove_pending assumes prove_queue, prove_watch assumes all three,
# and prove_result assumes all four. A run counts only with its predecessors.
tasks=(
  "drain prove_watch"
  "drain prove_pending"
  "drain prove_result"
  "drain cover"
  "drain prove_queue"
  "drain prove_buffer"
  "sq_forward prove"
  "sq_forward cover"
  "tlb_mark bmc"
  "tlb_mark cover"
  "tlb_ring bmc"
  "tlb_ring cover"
)
seeds=(1 2 3)
cycles=200000
jobs=${FORMAL_JOBS:-2}

failed=0
summary=()

report() {
  summary+=("$(printf '%-28s %-12s %6ss' "$1" "$2" "$3")")
}

# STRIPPED RTL
# read_slang cannot parse the units' own assertions, so the proofs read copies
# without them. The assertions still run in Verilator below.
if ! bash "$root/formal/strip_assertions.sh" "$work/rtl" "$root/rtl/mfl_pkg.sv" \
  "$root/rtl/mfl_store_forward.sv" "$root/rtl/mfl_store_queue.sv" "$root/rtl/mfl_store_buffer.sv" ||
  ! bash "$root/formal/strip_assertions.sh" "$work/rtl" "$root/rtl/mfl_tlb_pkg.sv" "$root/rtl/mfl_ram_1rw.sv" \
    "$root/rtl/mfl_tlb_l2_table.sv" "$root/rtl/mfl_tlb_l2.sv" "$root/rtl/mfl_tlb_ring.sv"; then
  echo "formal: cannot strip the RTL assertions" >&2
  exit 1
fi

# PROOFS
# The runs are independent and single-threaded, at most FORMAL_JOBS at a time,
# longest first.
for entry in "${tasks[@]}"; do
  read -r file task <<<"$entry"
  name=${file}_${task}
  rm -rf "${work:?}/$name" "$work/$name.elapsed"
  while [ "$(jobs -pr | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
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
    failed=1
  fi
  report "$name" "$status" "$elapsed"
done

# SIMULATION
# A harness with a stimulus file of its own lists it among its sources, and
# the others share sim_main.cpp.
build_sim() {
  local top=$1 define=$2
  shift 2
  local driver=$root/formal/sim_main.cpp
  local sources=()
  for source in "$@"; do
    if [[ $source == *.cpp ]]; then
      driver=$source
    else
      sources+=("$source")
    fi
  done
  verilator --cc --exe --build -j 2 --assert -O2 --x-assign unique --x-initial unique \
    --top-module "$top" -Mdir "$work/vl_$top" -CFLAGS "-D$define" \
    "${sources[@]}" "$driver" >"$work/vl_$top.log" 2>&1
}

sims=(
  "mfl_sq_forward_check TOP_FORWARD rtl/mfl_pkg.sv rtl/mfl_store_forward.sv rtl/mfl_store_queue.sv formal/mfl_sq_driver.sv formal/mfl_sq_state_check.sv formal/mfl_sq_forward_check.sv"
  "mfl_drain_check TOP_DRAIN rtl/mfl_pkg.sv rtl/mfl_store_forward.sv rtl/mfl_store_queue.sv rtl/mfl_store_buffer.sv formal/mfl_sq_driver.sv formal/mfl_sq_state_check.sv formal/mfl_drain_check.sv"
  "mfl_tlb_ring_check TOP_RING rtl/mfl_tlb_pkg.sv rtl/mfl_tlb_ring.sv formal/mfl_tlb_ring_check.sv formal/tlb_ring_sim.cpp"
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
    failed=1
  fi
  report "$name" "$status" "$elapsed"
done

printf '%s\n' "${summary[@]}"
exit $failed
