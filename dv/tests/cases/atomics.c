// =============================================================================
// atomics.c : AMOs, LR and SC, and fences on one hart
// =============================================================================

#include "common.h"

static volatile uint64_t cells[32] ALIGNED(64);
static volatile uint32_t words[32] ALIGNED(64);
static volatile uint64_t counter ALIGNED(64);
static volatile uint64_t shared[8] ALIGNED(64);

#define AMO_D(name, cell, operand)                                                     \
  ({                                                                                   \
    uint64_t old;                                                                      \
    __asm__ volatile(name " %0, %2, (%1)" : "=r"(old) : "r"(cell), "r"(operand) : "memory"); \
    old;                                                                               \
  })

static uint64_t amos(uint64_t seed) {
  uint64_t sum = 0;
  uint64_t a = seed | 0x8000000000000000ull;
  uint64_t b = seed >> 7;
  volatile uint64_t *c = cells;
  volatile uint32_t *w = words;

  for (int i = 0; i < 32; i++) cells[i] = seed * (uint64_t)(i + 3);
  for (int i = 0; i < 32; i++) words[i] = (uint32_t)(seed >> (i % 17)) ^ 0x80000000u;

  // Doublewords, plain and with acquire and release
  sum += AMO_D("amoswap.d", c + 0, a);
  sum += AMO_D("amoadd.d", c + 1, a);
  sum += AMO_D("amoxor.d.aq", c + 2, b);
  sum += AMO_D("amoand.d.rl", c + 3, a);
  sum += AMO_D("amoor.d.aqrl", c + 4, b);
  sum += AMO_D("amomin.d", c + 5, a);
  sum += AMO_D("amomax.d", c + 6, a);
  sum += AMO_D("amominu.d", c + 7, b);
  sum += AMO_D("amomaxu.d", c + 8, a);

  // Words, whose old value comes back sign-extended
  sum += AMO_D("amoswap.w.aq", w + 0, a);
  sum += AMO_D("amoadd.w", w + 1, a);
  sum += AMO_D("amoxor.w", w + 2, b);
  sum += AMO_D("amoand.w", w + 3, a);
  sum += AMO_D("amoor.w.rl", w + 4, b);
  sum += AMO_D("amomin.w", w + 5, b);
  sum += AMO_D("amomax.w", w + 6, a);
  sum += AMO_D("amominu.w.aqrl", w + 7, a);
  sum += AMO_D("amomaxu.w", w + 8, b);

  // Loads and stores right behind AMOs of the same doubleword
  for (int i = 9; i < 16; i++) {
    sum += AMO_D("amoadd.d", c + i, (uint64_t)i);
    sum += c[i];
    c[i] = sum;
    sum += AMO_D("amoxor.w", w + i, sum);
    sum += w[i];
  }
  return sum;
}

static uint64_t increment(volatile uint64_t *cell, uint64_t step) {
  uint64_t old;
  uint64_t failed;
  __asm__ volatile("1: lr.d.aq %0, (%2)\n"
                   "add  t0, %0, %3\n"
                   "sc.d.rl %1, t0, (%2)\n"
                   "bnez %1, 1b\n"
                   : "=&r"(old), "=&r"(failed)
                   : "r"(cell), "r"(step)
                   : "t0", "memory");
  return old;
}

static uint32_t increment_word(volatile uint32_t *cell, uint32_t step) {
  uint32_t old;
  uint64_t failed;
  __asm__ volatile("1: lr.w %0, (%2)\n"
                   "addw t0, %0, %3\n"
                   "sc.w %1, t0, (%2)\n"
                   "bnez %1, 1b\n"
                   : "=&r"(old), "=&r"(failed)
                   : "r"(cell), "r"(step)
                   : "t0", "memory");
  return old;
}

// Message passing on one hart, with each kind of fence between the steps
static uint64_t fences(uint64_t value) {
  uint64_t sum = 0;
  shared[0] = value;
  __asm__ volatile("fence w, w" ::: "memory");
  shared[1] = 1;
  __asm__ volatile("fence rw, rw" ::: "memory");
  sum += shared[1] + shared[0];
  __asm__ volatile("fence r, r" ::: "memory");
  shared[2] = sum;
  __asm__ volatile("fence.tso" ::: "memory");
  sum += shared[2];
  __asm__ volatile("fence r, rw" ::: "memory");
  shared[3] = sum;
  __asm__ volatile("fence iorw, iorw" ::: "memory");
  sum += shared[3];
  __asm__ volatile("fence.i" ::: "memory");
  shared[4] = sum;
  __asm__ volatile("fence rw, w" ::: "memory");
  sum += shared[4];
  return sum;
}

int main(void) {
  uint64_t state = 5;
  uint64_t sum = 0;
  int errors = 0;

  for (int round = 0; round < 4; round++) sum += amos(next_random(&state));

  counter = 0;
  for (uint64_t i = 1; i <= 20; i++) sum += increment(&counter, i);
  errors += counter != 210;
  words[20] = 0x7ffffff0u;
  for (uint32_t i = 0; i < 12; i++) sum += increment_word(&words[20], 3);
  errors += words[20] != 0x80000014u;

  for (int round = 0; round < 6; round++) sum += fences(sum + (uint64_t)round);

  // A reservation on a line of its own, next to a plain store
  shared[5] = increment(&shared[6], 9);
  errors += shared[6] != 9;
  return errors + (sum == 0);
}
