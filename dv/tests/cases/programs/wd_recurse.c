// ============================================================================
// wd_recurse.c  Recursion with stack arrays and frame chains
// ============================================================================

#include <stdint.h>

struct chain_node {
  const struct chain_node *parent;
  long depth;
  long weight;
};

volatile long result_sink;

__attribute__((noinline)) static void quick_sort(int *values, int low, int high) {
  if (low >= high) return;
  int pivot = values[(low + high) / 2];
  int left = low;
  int right = high;
  while (left <= right) {
    while (values[left] < pivot) left++;
    while (values[right] > pivot) right--;
    if (left <= right) {
      int swap = values[left];
      values[left] = values[right];
      values[right] = swap;
      left++;
      right--;
    }
  }
  quick_sort(values, low, right);
  quick_sort(values, left, high);
}

__attribute__((noinline)) static long ackermann(long m, long n) {
  if (m == 0) return n + 1;
  if (n == 0) return ackermann(m - 1, 1);
  return ackermann(m - 1, ackermann(m, n - 1));
}

// Each level keeps its node on its own stack and walks the chain of callers.
__attribute__((noinline)) static long walk_chain(const struct chain_node *parent, long depth) {
  struct chain_node node = {parent, depth, depth * 3 + 1};
  long sum = 0;
  for (const struct chain_node *p = &node; p != 0; p = p->parent) sum += p->weight ^ p->depth;
  if (depth < 12) sum += walk_chain(&node, depth + 1);
  return sum;
}

__attribute__((noinline)) static long hanoi(int disks, int from, int to, int spare, long *moves) {
  if (disks == 0) return 0;
  long cost = hanoi(disks - 1, from, spare, to, moves);
  moves[from * 3 + to]++;
  cost += disks;
  cost += hanoi(disks - 1, spare, to, from, moves);
  return cost;
}

int main(void) {
  int values[32];
  long moves[9] = {0};
  uint32_t seed = 12345u;
  for (int i = 0; i < 32; i++) {
    seed = seed * 1103515245u + 12345u;
    values[i] = (int)(seed >> 16) & 0x3ff;
  }
  quick_sort(values, 0, 31);
  long check = 0;
  for (int i = 0; i < 32; i++) check += values[i] * (i + 1);
  check += ackermann(2, 3);
  check += walk_chain(0, 0);
  check += hanoi(5, 0, 2, 1, moves);
  for (int i = 0; i < 9; i++) check ^= moves[i] << i;
  result_sink = check;
  return 0;
}
