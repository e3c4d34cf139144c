#include <stdint.h>

#define NODES 96

struct node {
  struct node *next;
  int64_t value;
  int32_t key;
  int16_t tag;
  uint8_t flags;
};

static struct node pool[NODES];
static uint8_t order[NODES];

int main(void) {
  uint32_t state = 0x13579bdfu;
  for (int i = 0; i < NODES; i++)
    order[i] = (uint8_t)i;

  /* shuffle the node order */
  for (int i = NODES - 1; i > 0; i--) {
    state = state * 1664525u + 1013904223u;
    int j = (int)((state >> 8) % (uint32_t)(i + 1));
    uint8_t swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }

  /* link and fill */
  for (int i = 0; i < NODES; i++) {
    struct node *item = &pool[order[i]];
    item->next = i + 1 < NODES ? &pool[order[i + 1]] : 0;
    item->value = (int64_t)i * -7919 + 3;
    item->key = i * 31;
    item->tag = (int16_t)(i - 40);
    item->flags = (uint8_t)(0x80 | i);
  }

  /* walk, updating every third node */
  int64_t sum = 0;
  for (int round = 0; round < 3; round++) {
    int position = 0;
    for (struct node *item = &pool[order[0]]; item; item = item->next) {
      sum += item->value + item->key + item->tag + item->flags;
      if (position % 3 == round)
        item->value += 1;
      position++;
    }
  }

  int64_t expected = 0;
  for (int i = 0; i < NODES; i++)
    expected += 3 * ((int64_t)i * -7919 + 3 + i * 31 + (i - 40) + (0x80 | i));
  expected += 3 * (NODES / 3);
  return sum != expected;
}
