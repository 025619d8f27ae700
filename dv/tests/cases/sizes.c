// =============================================================================
// sizes.c : access sizes, store forwarding and 4K aliases
// =============================================================================

#include "common.h"

static volatile uint8_t area[8192] ALIGNED(4096);
static uint64_t results[64];

// Store, then `distance` loads of other doublewords, then a load of the store
#define FORWARD(distance, st, ld, type, offset)                        \
  do {                                                                  \
    type value;                                                         \
    __asm__ volatile(st " %1, 0(%2)\n"                                  \
                     ".rept " #distance "\n"                            \
                     "ld   t0, 64(%2)\n"                                \
                     ".endr\n" ld " %0, " #offset "(%2)\n"              \
                     : "=&r"(value)                                     \
                     : "r"(pattern), "r"(base)                          \
                     : "t0", "memory");                                 \
    sum = sum * 31 + (uint64_t)value;                                   \
  } while (0)

static uint64_t forwarding(volatile uint8_t *base, uint64_t pattern) {
  uint64_t sum = 0;

  // Contained loads at every distance from 0 to 10
  FORWARD(0, "sd", "ld", int64_t, 0);
  FORWARD(1, "sd", "lw", int32_t, 4);
  FORWARD(2, "sd", "lwu", uint32_t, 0);
  FORWARD(3, "sd", "lh", int16_t, 6);
  FORWARD(4, "sd", "lhu", uint16_t, 2);
  FORWARD(5, "sd", "lb", int8_t, 7);
  FORWARD(6, "sd", "lbu", uint8_t, 3);
  FORWARD(7, "sw", "lw", int32_t, 0);
  FORWARD(8, "sw", "lh", int16_t, 2);
  FORWARD(9, "sh", "lbu", uint8_t, 1);
  FORWARD(10, "sb", "lb", int8_t, 0);

  // Loads wider than the store, which cannot forward
  FORWARD(0, "sw", "ld", int64_t, 0);
  FORWARD(2, "sh", "lw", int32_t, 0);
  FORWARD(4, "sb", "lhu", uint16_t, 0);
  FORWARD(1, "sb", "ld", int64_t, 0);
  return sum;
}

// The compiler turns signed loads of volatile data into unsigned loads and
// shifts, so the signed forms are written out
#define SIGNED_LOAD(op, pointer)                                                     \
  ({                                                                                \
    int64_t value;                                                                  \
    __asm__ volatile(op " %0, 0(%1)" : "=r"(value) : "r"(pointer) : "memory");     \
    (uint64_t)value;                                                                \
  })

// Every size, signed and unsigned, at every aligned offset of a doubleword
static uint64_t sizes(volatile uint8_t *base) {
  volatile uint16_t *half = (volatile uint16_t *)base;
  volatile uint32_t *word = (volatile uint32_t *)base;
  volatile uint64_t *dword = (volatile uint64_t *)base;
  uint64_t sum = 0;

  for (int i = 0; i < 16; i++) dword[i] = 0x8070605040302010ull * (uint64_t)(i + 1);
  for (int i = 0; i < 128; i++) sum += SIGNED_LOAD("lb", base + i) + base[i];
  for (int i = 0; i < 64; i++) sum += SIGNED_LOAD("lh", half + i) + half[i];
  for (int i = 0; i < 32; i++) sum += SIGNED_LOAD("lw", word + i) + word[i];
  for (int i = 0; i < 16; i++) sum ^= dword[i];

  for (int i = 0; i < 128; i++) base[i] = (uint8_t)(0x80 + i * 3);
  for (int i = 0; i < 32; i += 3) half[i] = (uint16_t)(0x8001 * i);
  for (int i = 0; i < 16; i += 5) word[i] = 0x80000001u * (uint32_t)i;
  for (int i = 0; i < 16; i++) sum += dword[i] + SIGNED_LOAD("lb", base + i * 8 + 7);
  return sum;
}

// The same page offsets in two pages, written and read in turn
static uint64_t aliases(volatile uint8_t *low, volatile uint8_t *high) {
  volatile uint64_t *a = (volatile uint64_t *)low;
  volatile uint64_t *b = (volatile uint64_t *)high;
  volatile uint32_t *bw = (volatile uint32_t *)high;
  uint64_t sum = 0;

  for (int i = 0; i < 40; i++) {
    int slot = (i * 13) % 64;
    a[slot] = (uint64_t)i * 0x0101010101010101ull;
    sum += b[slot];
    b[slot] = sum;
    sum += a[slot] + bw[2 * slot + 1];
  }
  return sum;
}

int main(void) {
  uint64_t state = 7;
  uint64_t check = 0;

  for (int round = 0; round < 3; round++) {
    uint64_t pattern = next_random(&state) | 0x8000000080008080ull;
    results[round] = forwarding(area + 256 * round, pattern);
    results[8 + round] = sizes(area + 1024 + 128 * round);
    results[16 + round] = aliases(area + 2048 + 64 * round, area + 2048 + 4096 + 64 * round);
  }
  for (int i = 0; i < 64; i++) check += results[i];
  return check == 0;
}
