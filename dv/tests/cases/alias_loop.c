#include <stdint.h>

#define SLOTS 16
#define ROUNDS 240

static volatile int64_t slots[SLOTS];
static volatile int32_t words[SLOTS];

int main(void) {
  int64_t shadow[SLOTS];
  int32_t shadow_words[SLOTS];
  for (int i = 0; i < SLOTS; i++) {
    slots[i] = i * 0x0101010101010101ll;
    shadow[i] = i * 0x0101010101010101ll;
    words[i] = -i;
    shadow_words[i] = -i;
  }

  int64_t sum = 0;
  int64_t shadow_sum = 0;
  for (int round = 0; round < ROUNDS; round++) {
    int a = round & (SLOTS - 1);
    int b = (round * 5 + 3) & (SLOTS - 1);

    /* store then reload the same slot */
    slots[a] = slots[b] + round;
    sum += slots[a];
    shadow[a] = shadow[b] + round;
    shadow_sum += shadow[a];

    /* word store, doubleword load of the slot it narrows */
    words[a] = (int32_t)slots[a];
    sum ^= words[a];
    shadow_words[a] = (int32_t)shadow[a];
    shadow_sum ^= shadow_words[a];

    /* half store into the middle of a doubleword, then the whole doubleword */
    volatile int16_t *half = (volatile int16_t *)&slots[b] + 1;
    *half = (int16_t)(round - 100);
    sum += slots[b];
    int16_t *shadow_half = (int16_t *)&shadow[b] + 1;
    *shadow_half = (int16_t)(round - 100);
    shadow_sum += shadow[b];
  }
  return sum != shadow_sum;
}
