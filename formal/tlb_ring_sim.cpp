// Random stimulus for the ring harness, so that its assertions also run in Verilator.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "Vmfl_tlb_ring_check.h"
#include "verilated.h"

namespace {

std::mt19937_64 rng;

uint64_t pick(uint64_t range) { return rng() % range; }
bool chance(unsigned percent) { return pick(100) < percent; }

constexpr unsigned kNodes = 3;

}  // namespace

int main(int argc, char** argv) {
  const auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const std::string seed_arg = context->commandArgsPlusMatch("seed=");
  const uint64_t seed = seed_arg.empty() ? 1 : std::strtoull(seed_arg.c_str() + 6, nullptr, 10);
  const std::string cycles_arg = context->commandArgsPlusMatch("cycles=");
  const uint64_t cycles =
      cycles_arg.empty() ? 100000 : std::strtoull(cycles_arg.c_str() + 8, nullptr, 10);
  rng.seed(seed);

  const auto top = std::make_unique<Vmfl_tlb_ring_check>(context.get());

  // Node resets come now and then and last up to 200 cycles, so that a
  // stop passes traffic through for a while. The ring reset comes rarely.
  uint64_t ring_reset_left = 4;
  uint64_t node_reset_left[kNodes] = {0, 0, 0};
  uint64_t sync_backs = 0;
  for (uint64_t cycle = 0; cycle < cycles && !context->gotFinish(); cycle++) {
    if (ring_reset_left == 0 && pick(20000) == 0) {
      ring_reset_left = 1 + pick(3);
    }
    top->i_rst_n = ring_reset_left == 0;
    if (ring_reset_left > 0) {
      ring_reset_left--;
    }
    unsigned node_rst_n = 0;
    unsigned bcast = 0;
    unsigned finish = 0;
    for (unsigned n = 0; n < kNodes; n++) {
      if (node_reset_left[n] == 0 && pick(3000) == 0) {
        node_reset_left[n] = 1 + pick(200);
      }
      if (node_reset_left[n] == 0) {
        node_rst_n |= 1u << n;
      } else {
        node_reset_left[n]--;
      }
      if (chance(30)) {
        bcast |= 1u << n;
      }
      if (chance(40)) {
        finish |= 1u << n;
      }
    }
    top->i_pick_node_rst_n = node_rst_n;
    top->i_pick_bcast = bcast;
    top->i_pick_finish = finish;
    top->i_clk = 0;
    top->eval();
    context->timeInc(1);
    sync_backs += __builtin_popcount(top->o_sync_back);
    top->i_clk = 1;
    top->eval();
    context->timeInc(1);
  }

  top->final();
  if (context->gotError()) {
    std::printf("FAIL seed %llu\n", static_cast<unsigned long long>(seed));
    return 1;
  }
  if (sync_backs == 0) {
    std::printf("FAIL seed %llu, no broadcast returned\n", static_cast<unsigned long long>(seed));
    return 1;
  }
  std::printf("PASS seed %llu, %llu cycles, %llu broadcasts returned\n",
              static_cast<unsigned long long>(seed), static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(sync_backs));
  return 0;
}
