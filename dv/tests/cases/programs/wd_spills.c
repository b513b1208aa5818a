// ============================================================================
// wd_spills.c  Register pressure, spills and callee-saved registers
// ============================================================================

#include <stdint.h>

volatile uint64_t result_sink;

__attribute__((noinline)) static uint64_t rotate(uint64_t value, int amount) {
  return (value << amount) | (value >> (64 - amount));
}

// Twenty-four live words force spills and reloads around every call.
__attribute__((noinline)) static uint64_t mix_round(const uint64_t *input, uint64_t key) {
  uint64_t a0 = input[0] ^ key, a1 = input[1], a2 = input[2], a3 = input[3];
  uint64_t a4 = input[4], a5 = input[5], a6 = input[6], a7 = input[7];
  uint64_t b0 = a0 + a4, b1 = a1 + a5, b2 = a2 + a6, b3 = a3 + a7;
  uint64_t b4 = a0 ^ a7, b5 = a1 ^ a6, b6 = a2 ^ a5, b7 = a3 ^ a4;
  uint64_t c0 = rotate(b0, 7), c1 = rotate(b1, 11), c2 = rotate(b2, 13), c3 = rotate(b3, 17);
  uint64_t c4 = b4 * 3, c5 = b5 * 5, c6 = b6 * 7, c7 = b7 * 9;
  uint64_t d = rotate(c0 ^ c4, 5) + rotate(c1 ^ c5, 9) + rotate(c2 ^ c6, 21) + rotate(c3 ^ c7, 29);
  return d + a0 + a1 + a2 + a3 + a4 + a5 + a6 + a7 + b0 + b1 + b2 + b3 + b4 + b5 + b6 + b7 + c0 +
         c1 + c2 + c3 + c4 + c5 + c6 + c7;
}

__attribute__((noinline)) static uint64_t saved_chain(uint64_t seed, int depth) {
  uint64_t s1 = seed * 3, s2 = seed + 17, s3 = seed ^ 0x55, s4 = seed >> 3;
  uint64_t s5 = seed << 2, s6 = seed - 9, s7 = seed | 6, s8 = seed & 0xff;
  if (depth > 0) {
    uint64_t inner = saved_chain(s1 ^ s5, depth - 1);
    s1 += inner;
    s2 ^= inner;
    s3 += rotate(inner, depth + 1);
  }
  return s1 + s2 + s3 + s4 + s5 + s6 + s7 + s8;
}

int main(void) {
  uint64_t block[8];
  for (int i = 0; i < 8; i++) block[i] = 0x0123456789abcdefull * (uint64_t)(i + 1);
  uint64_t hash = 0;
  for (int round = 0; round < 20; round++) {
    hash ^= mix_round(block, hash + (uint64_t)round);
    block[round & 7] = hash;
  }
  for (int depth = 1; depth < 7; depth++) hash += saved_chain(hash, depth);
  result_sink = hash;
  return 0;
}
