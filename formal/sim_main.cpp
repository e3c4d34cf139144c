// Random stimulus for the formal harnesses, so that their assertions also run in Verilator.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "verilated.h"

#if defined(TOP_FORWARD)
#include "Vmfl_sq_forward_check.h"
using Top = Vmfl_sq_forward_check;
#elif defined(TOP_DRAIN)
#include "Vmfl_drain_check.h"
using Top = Vmfl_drain_check;
#else
#error "define TOP_FORWARD or TOP_DRAIN"
#endif

namespace {

std::mt19937_64 rng;

uint64_t pick(uint64_t range) { return rng() % range; }
bool chance(unsigned percent) { return pick(100) < percent; }

// Addresses come from a few dwords on two lines of two pages, so that stores
// and loads meet often.
uint64_t near_dword() {
  const uint64_t page = pick(2);
  const uint64_t line = pick(2);
  const uint64_t dword = pick(2);
  return (page << 9) | (line << 3) | dword;
}

void drive_store_queue(Top& top) {
  top.i_pick_alloc_count = pick(4);
  top.i_pick_alloc_lane = pick(4);
  top.i_pick_rob_gap = chance(30);
  top.i_pick_sta_valid = chance(50);
  top.i_pick_sta_idx = pick(4);
  top.i_pick_sta_fault = chance(3);
  top.i_pick_sta_dword = near_dword();
  top.i_pick_sta_size = pick(4);
  top.i_pick_sta_offset = pick(8);
  top.i_pick_std_valid = chance(50);
  top.i_pick_std_idx = pick(4);
  top.i_pick_retire_count = pick(5);
  top.i_pick_flush = chance(4);
  top.i_pick_flush_idx = pick(4);
}

#if defined(TOP_FORWARD)
void drive(Top& top) {
  drive_store_queue(top);
  top.i_pick_std_data = rng();
  top.i_pick_drain_ready = chance(60);
  top.i_pick_search_valid = chance(70);
  top.i_pick_search_rank = pick(5);
  top.i_pick_search_offset = near_dword() & 0x1ff;
  top.i_pick_search_size = pick(4);
  top.i_pick_search_byte = pick(8);
  top.i_pick_filter_valid = chance(50);
  top.i_pick_filter_ppn = pick(2);
}
#else
void drive(Top& top) {
  drive_store_queue(top);
  top.i_pick_wr_ready = chance(60);
  top.i_pick_resp_valid = chance(50);
  top.i_pick_resp_entry = pick(4);
  top.i_pick_resp_status = chance(70) ? 0 : pick(3);
  top.i_pick_resp_mshr = pick(2);
  top.i_pick_mshr_busy = pick(4);
  top.i_pick_event_valid = chance(5);
  top.i_pick_event_line = near_dword() >> 3;
  top.i_pick_csb_close = chance(3);
  top.i_pick_search_valid = chance(70);
  top.i_pick_watch_dword = near_dword();
  top.i_pick_watch_lane = pick(8);
}
#endif

}  // namespace

int main(int argc, char** argv) {
  const auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // Each match overwrites the string of the previous one.
  const std::string seed_arg = context->commandArgsPlusMatch("seed=");
  const uint64_t seed = seed_arg.empty() ? 1 : std::strtoull(seed_arg.c_str() + 6, nullptr, 10);
  const std::string cycles_arg = context->commandArgsPlusMatch("cycles=");
  const uint64_t cycles =
      cycles_arg.empty() ? 100000 : std::strtoull(cycles_arg.c_str() + 8, nullptr, 10);
  rng.seed(seed);

  const auto top = std::make_unique<Top>(context.get());

  // Reset for a few cycles at the start and now and then under traffic.
  uint64_t reset_left = 4;
  for (uint64_t cycle = 0; cycle < cycles && !context->gotFinish(); cycle++) {
    if (reset_left == 0 && pick(5000) == 0) {
      reset_left = 1 + pick(3);
    }
    top->i_rst_n = reset_left == 0;
    if (reset_left > 0) {
      reset_left--;
    }
    drive(*top);
    top->i_clk = 0;
    top->eval();
    context->timeInc(1);
    top->i_clk = 1;
    top->eval();
    context->timeInc(1);
  }

  top->final();
  if (context->gotError()) {
    std::printf("FAIL seed %llu\n", static_cast<unsigned long long>(seed));
    return 1;
  }
  std::printf("PASS seed %llu, %llu cycles\n", static_cast<unsigned long long>(seed),
              static_cast<unsigned long long>(cycles));
  return 0;
}
