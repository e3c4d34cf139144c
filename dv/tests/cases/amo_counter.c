#include <stdint.h>

#define ROUNDS 120
#define SLOTS 16

/* Shared with the second agent, alone on its line */
static struct {
  int64_t value;
  int64_t pad[7];
} counter __attribute__((aligned(64)));

/* Private to the program, so the trace gives every AMO result here */
static struct {
  int64_t wide;
  int32_t narrow;
  int32_t pad[13];
} mix __attribute__((aligned(64)));

static volatile int64_t slots[SLOTS];

static int64_t amo_min_d(int64_t *where, int64_t value) {
  int64_t old;
  __asm__ volatile("amomin.d %0, %2, (%1)" : "=r"(old) : "r"(where), "r"(value) : "memory");
  return old;
}

static int64_t amo_max_d(int64_t *where, int64_t value) {
  int64_t old;
  __asm__ volatile("amomax.d %0, %2, (%1)" : "=r"(old) : "r"(where), "r"(value) : "memory");
  return old;
}

static uint64_t amo_minu_d(int64_t *where, uint64_t value) {
  uint64_t old;
  __asm__ volatile("amominu.d %0, %2, (%1)" : "=r"(old) : "r"(where), "r"(value) : "memory");
  return old;
}

static int32_t amo_maxu_w(int32_t *where, uint32_t value) {
  int32_t old;
  __asm__ volatile("amomaxu.w %0, %2, (%1)" : "=r"(old) : "r"(where), "r"(value) : "memory");
  return old;
}

static int32_t amo_min_w(int32_t *where, int32_t value) {
  int32_t old;
  __asm__ volatile("amomin.w %0, %2, (%1)" : "=r"(old) : "r"(where), "r"(value) : "memory");
  return old;
}

int main(void) {
  int64_t wide = 0;
  int32_t narrow = 0;
  int64_t check = 0;
  int64_t shadow_check = 0;
  int64_t shadow[SLOTS];
  for (int slot = 0; slot < SLOTS; slot++)
    shadow[slot] = 0;

  for (int round = 0; round < ROUNDS; round++) {
    /* alone, the program sees only its own increments */
    int64_t before = __atomic_fetch_add(&counter.value, 1, __ATOMIC_RELAXED);
    if (before != round)
      return 1;

    /* every AMO function on private words, with the sign bit set often */
    int64_t operand = (int64_t)(0x9E3779B97F4A7C15ull * (uint64_t)(round + 1));
    int32_t small = (int32_t)(operand >> 17);
    int64_t seen;
    int32_t seen_narrow;
    switch (round % 8) {
    case 0:
      seen = __atomic_exchange_n(&mix.wide, operand, __ATOMIC_RELAXED);
      if (seen != wide)
        return 2;
      wide = operand;
      break;
    case 1:
      seen = __atomic_fetch_xor(&mix.wide, operand, __ATOMIC_RELAXED);
      if (seen != wide)
        return 2;
      wide ^= operand;
      break;
    case 2:
      seen = __atomic_fetch_and(&mix.wide, operand | 0x00FF00FF00FF00FFll, __ATOMIC_RELAXED);
      if (seen != wide)
        return 2;
      wide &= operand | 0x00FF00FF00FF00FFll;
      break;
    case 3:
      seen = __atomic_fetch_or(&mix.wide, operand & 0x0F0F0F0F0F0F0F0Fll, __ATOMIC_RELAXED);
      if (seen != wide)
        return 2;
      wide |= operand & 0x0F0F0F0F0F0F0F0Fll;
      break;
    case 4:
      seen = amo_min_d(&mix.wide, operand);
      if (seen != wide)
        return 2;
      wide = operand < wide ? operand : wide;
      break;
    case 5:
      seen = amo_max_d(&mix.wide, operand);
      if (seen != wide)
        return 2;
      wide = operand > wide ? operand : wide;
      break;
    case 6:
      seen = (int64_t)amo_minu_d(&mix.wide, (uint64_t)operand);
      if (seen != wide)
        return 2;
      wide = (uint64_t)operand < (uint64_t)wide ? operand : wide;
      break;
    default:
      seen_narrow = amo_maxu_w(&mix.narrow, (uint32_t)small);
      if (seen_narrow != narrow)
        return 3;
      narrow = (uint32_t)small > (uint32_t)narrow ? small : narrow;
      seen_narrow = amo_min_w(&mix.narrow, small ^ (int32_t)0x80000000);
      if (seen_narrow != narrow)
        return 3;
      narrow = (small ^ (int32_t)0x80000000) < narrow ? (small ^ (int32_t)0x80000000) : narrow;
      seen_narrow = __atomic_fetch_add(&mix.narrow, small, __ATOMIC_RELAXED);
      if (seen_narrow != narrow)
        return 3;
      narrow = (int32_t)((uint32_t)narrow + (uint32_t)small);
      break;
    }

    /* ordinary loads and stores between the atomics */
    slots[round % SLOTS] += round;
    shadow[round % SLOTS] += round;
    check += slots[(round * 5 + 3) % SLOTS];
    shadow_check += shadow[(round * 5 + 3) % SLOTS];
  }

  if (mix.wide != wide || mix.narrow != narrow)
    return 4;
  return check != shadow_check;
}
