// ============================================================================
// wd_deep.c  Deep recursion with frames larger than a line
// ============================================================================

#include <stdint.h>

#define FRAME_WORDS 96
#define DEPTH       64

volatile long result_sink;

// Reads a caller's frame through an argument register, not sp
__attribute__((noinline)) static long frame_sum(const long *frame, int count, int stride) {
  long sum = 0;
  for (int i = 0; i < count; i += stride) sum += frame[i];
  return sum;
}

// Each level keeps 768 bytes of locals, one word written a line. The loops
// are unrolled so that the words are reached through sp, not a pointer.
__attribute__((noinline)) static long descend(int depth, long seed) {
  long frame[FRAME_WORDS];
#pragma GCC unroll 12
  for (int i = 0; i < FRAME_WORDS; i += 8) frame[i] = seed + i * depth;
  frame[FRAME_WORDS - 1] = depth;
  frame[1] = (depth & 7) == 3 ? frame_sum(frame, FRAME_WORDS, 8) : seed;

  long below = depth < DEPTH ? descend(depth + 1, seed * 5 + depth) : 0;

  long sum = below;
#pragma GCC unroll 12
  for (int i = 0; i < FRAME_WORDS; i += 8) sum += frame[i] ^ i;
  return sum + frame[FRAME_WORDS - 1] + frame[1];
}

__attribute__((noinline)) static long ackermann(long m, long n) {
  if (m == 0) return n + 1;
  if (n == 0) return ackermann(m - 1, 1);
  return ackermann(m - 1, ackermann(m, n - 1));
}

int main(void) {
  long local[16];
#pragma GCC unroll 16
  for (int i = 0; i < 16; i++) local[i] = 3 * i + 1;

  // The stores must reach the stack cache before the pointer reads them
  __asm__ volatile("" ::: "memory");
  long total = ackermann(2, 2);
  total += frame_sum(local, 16, 1);

  for (int pass = 0; pass < 2; pass++) total += descend(0, 17 + pass);
  result_sink = total;
  return 0;
}
