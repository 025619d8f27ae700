// =============================================================================
// hash_sort.c : open-addressing hash table and an insertion sort
// =============================================================================

#include "common.h"

#define SLOTS 128
#define KEYS 80
#define SORTED 72

struct slot {
  uint32_t key;
  int32_t value;
};

static struct slot table[SLOTS] ALIGNED(64);
static int16_t numbers[SORTED] ALIGNED(64);
static uint32_t keys[KEYS];

static unsigned hash(uint32_t key) { return (key * 2654435761u) >> 25; }

static void insert(uint32_t key, int32_t value) {
  unsigned i = hash(key);
  while (table[i].key != 0 && table[i].key != key) i = (i + 1) % SLOTS;
  table[i].key = key;
  table[i].value = value;
}

static int lookup(uint32_t key, int32_t *value) {
  unsigned i = hash(key);
  while (table[i].key != 0) {
    if (table[i].key == key) {
      *value = table[i].value;
      return 1;
    }
    i = (i + 1) % SLOTS;
  }
  return 0;
}

static void sort(int16_t *list, unsigned count) {
  for (unsigned i = 1; i < count; i++) {
    int16_t item = list[i];
    unsigned j = i;
    while (j > 0 && list[j - 1] > item) {
      list[j] = list[j - 1];
      j--;
    }
    list[j] = item;
  }
}

int main(void) {
  uint64_t state = 23;
  int errors = 0;

  for (unsigned i = 0; i < KEYS; i++) {
    keys[i] = (uint32_t)next_random(&state) | 1;
    insert(keys[i], -(int32_t)i * 1000);
  }
  for (unsigned i = 0; i < KEYS; i += 2) insert(keys[i], (int32_t)i);
  for (unsigned i = 0; i < KEYS; i++) {
    int32_t value;
    int32_t expected = (i % 2 == 0) ? (int32_t)i : -(int32_t)i * 1000;
    if (!lookup(keys[i], &value) || value != expected) errors++;
  }

  for (unsigned i = 0; i < SORTED; i++) numbers[i] = (int16_t)next_random(&state);
  sort(numbers, SORTED);
  for (unsigned i = 1; i < SORTED; i++) errors += numbers[i - 1] > numbers[i];
  return errors;
}
