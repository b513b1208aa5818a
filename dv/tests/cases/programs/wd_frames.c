// ============================================================================
// wd_frames.c  Frame-pointer walks, variable-length arrays and stack lists
// ============================================================================

#include <stdint.h>

struct list_cell {
  struct list_cell *next;
  long value;
};

volatile long result_sink;

// The frame record sits just below s0: return address at -8, caller's s0 at -16.
__attribute__((noinline)) static long frame_depth(void) {
  uintptr_t *frame = (uintptr_t *)__builtin_frame_address(0);
  long depth = 0;
  while (frame != 0 && depth < 32) {
    frame = (uintptr_t *)frame[-2];
    depth++;
  }
  return depth;
}

__attribute__((noinline)) static long nested(int level, struct list_cell *head) {
  struct list_cell cell = {head, level * 11};
  if (level > 0) return nested(level - 1, &cell) + level;
  long sum = frame_depth();
  for (struct list_cell *p = &cell; p != 0; p = p->next) sum += p->value;
  return sum;
}

// A variable-length array keeps s0 as the frame base even at -O2.
__attribute__((noinline)) static long vla_sum(int count, long seed) {
  long table[count];
  for (int i = 0; i < count; i++) table[i] = seed + i * i;
  long sum = 0;
  for (int i = count - 1; i >= 0; i -= 2) sum += table[i] - table[count - 1 - i];
  return sum;
}

int main(void) {
  long total = 0;
  for (int round = 0; round < 4; round++) {
    total += nested(8 + round, 0);
    total += vla_sum(10 + 3 * round, total);
  }
  result_sink = total;
  return 0;
}
