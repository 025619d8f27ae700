// =============================================================================
// copy_list.c : memory copies and a linked-list walk
// =============================================================================

#include "common.h"

#define NODES 96

struct node {
  struct node *next;
  uint32_t key;
  uint16_t weight;
  int8_t bias;
  uint8_t flags;
};

static uint8_t source[1024] ALIGNED(64);
static uint8_t target[1024] ALIGNED(64);
static struct node pool[NODES] ALIGNED(64);

// Copy by the widest size that both pointers allow
static void copy(uint8_t *to, const uint8_t *from, unsigned length) {
  unsigned i = 0;
  if ((((uintptr_t)to ^ (uintptr_t)from) & 7) == 0) {
    while (i < length && (((uintptr_t)(from + i)) & 7) != 0) {
      to[i] = from[i];
      i++;
    }
    for (; i + 8 <= length; i += 8) *(uint64_t *)(to + i) = *(const uint64_t *)(from + i);
  } else if ((((uintptr_t)to ^ (uintptr_t)from) & 1) == 0) {
    if (((uintptr_t)from & 1) != 0 && i < length) {
      to[i] = from[i];
      i++;
    }
    for (; i + 2 <= length; i += 2) *(uint16_t *)(to + i) = *(const uint16_t *)(from + i);
  }
  for (; i < length; i++) to[i] = from[i];
}

static uint64_t compare(const uint8_t *a, const uint8_t *b, unsigned length) {
  for (unsigned i = 0; i < length; i++) {
    if (a[i] != b[i]) return 1;
  }
  return 0;
}

// Nodes linked in a shuffled order, so that the walk jumps between lines
static struct node *build_list(uint64_t *state) {
  unsigned order[NODES];
  for (unsigned i = 0; i < NODES; i++) order[i] = i;
  for (unsigned i = NODES - 1; i > 0; i--) {
    unsigned j = (unsigned)(next_random(state) % (i + 1));
    unsigned swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }
  for (unsigned i = 0; i < NODES; i++) {
    struct node *n = &pool[order[i]];
    n->next = (i + 1 < NODES) ? &pool[order[i + 1]] : 0;
    n->key = (uint32_t)next_random(state);
    n->weight = (uint16_t)(0x8000 + i * 523);
    n->bias = (int8_t)(i * 37);
    n->flags = (uint8_t)(i & 3);
  }
  return &pool[order[0]];
}

static uint64_t walk(const struct node *n) {
  uint64_t sum = 0;
  for (; n != 0; n = n->next) {
    sum += n->key + n->weight;
    if (n->flags == 1) sum -= (uint64_t)(int64_t)n->bias;
  }
  return sum;
}

int main(void) {
  uint64_t state = 11;
  uint64_t errors = 0;
  uint64_t first;
  struct node *head;

  for (unsigned i = 0; i < sizeof(source); i++) source[i] = (uint8_t)next_random(&state);

  // Aligned, halfword-aligned and byte-aligned copies
  copy(target, source, 256);
  errors += compare(target, source, 256);
  copy(target + 258, source + 2, 200);
  errors += compare(target + 258, source + 2, 200);
  copy(target + 515, source + 9, 150);
  errors += compare(target + 515, source + 9, 150);
  copy(target + 768, target, 128);
  errors += compare(target + 768, source, 128);

  head = build_list(&state);
  first = walk(head);
  errors += walk(head) != first;
  return (int)errors;
}
