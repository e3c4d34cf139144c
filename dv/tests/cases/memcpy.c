#include <stdint.h>

#define LENGTH 1040

static uint8_t source[LENGTH];
static uint8_t target[LENGTH];

static uint32_t next_random(uint32_t *state) {
  *state = *state * 1103515245u + 12345u;
  return *state >> 16;
}

static void copy(uint8_t *to, const uint8_t *from, unsigned long count) {
  /* doubleword body when both pointers share an alignment */
  if ((((uintptr_t)to ^ (uintptr_t)from) & 7) == 0) {
    while (count && ((uintptr_t)to & 7)) {
      *to++ = *from++;
      count--;
    }
    uint64_t *to_word = (uint64_t *)to;
    const uint64_t *from_word = (const uint64_t *)from;
    for (; count >= 8; count -= 8)
      *to_word++ = *from_word++;
    to = (uint8_t *)to_word;
    from = (const uint8_t *)from_word;
  }
  while (count--)
    *to++ = *from++;
}

int main(void) {
  uint32_t state = 0x2468ace1u;
  for (int i = 0; i < LENGTH; i++)
    source[i] = (uint8_t)next_random(&state);

  copy(target + 3, source + 3, 700);
  copy(target + 720, source + 1, 250);
  copy(target + 16, target + 600, 64);

  /* check against the source */
  int errors = 0;
  for (int i = 3; i < 16; i++)
    errors += target[i] != source[i];
  for (int i = 16; i < 80; i++)
    errors += target[i] != source[i + 584];
  for (int i = 80; i < 703; i++)
    errors += target[i] != source[i];
  for (int i = 720; i < 970; i++)
    errors += target[i] != source[i - 719];
  return errors;
}
