// ============================================================================
// wd_streams.c  Copies over arrays larger than the data cache
// ============================================================================

#include <stdint.h>

#define ARRAY_WORDS 2048
#define LINE_WORDS  8
#define LINES       (ARRAY_WORDS / LINE_WORDS)

// Placed in .data, so that start-up does not spend 6,000 stores clearing them
__attribute__((section(".data"))) long source_a[ARRAY_WORDS];
__attribute__((section(".data"))) long source_b[ARRAY_WORDS];
__attribute__((section(".data"))) long target[ARRAY_WORDS];

volatile long result_sink;

// One word a line, so every line is written once at little cost
__attribute__((noinline)) static void fill(long *array, uint32_t seed) {
  for (int line = 0; line < LINES; line++) {
    seed = seed * 1103515245u + 12345u;
    array[line * LINE_WORDS + (line & 3)] = (long)(seed >> 8);
  }
}

// Two adjacent words a line, so the second load meets the first one's miss
__attribute__((noinline)) static void combine(long *out, const long *left, const long *right) {
  for (int line = 0; line < LINES; line++) {
    int word = line * LINE_WORDS + (line & 3);
    out[word] = left[word] + right[word];
    out[word + 1] = left[word + 1] ^ right[word];
  }
}

__attribute__((noinline)) static long checksum(const long *array, int stride) {
  long sum = 0;
  for (int word = 0; word < ARRAY_WORDS; word += stride) sum += array[word] ^ word;
  return sum;
}

// The caller reads the buffer through sp, this loop through a pointer
__attribute__((noinline)) static void gather(long *buffer, const long *array, int count) {
  for (int i = 0; i < count; i++) buffer[i] = array[i * 61 * LINE_WORDS % ARRAY_WORDS];
}

__attribute__((noinline)) static void insertion_sort(long *values, int count) {
  for (int i = 1; i < count; i++) {
    long key = values[i];
    int position = i - 1;
    while (position >= 0 && values[position] > key) {
      values[position + 1] = values[position];
      position--;
    }
    values[position + 1] = key;
  }
}

int main(void) {
  long buffer[16];
  long total = 0;

  fill(source_a, 11u);
  fill(source_b, 29u);
  combine(target, source_a, source_b);
  total += checksum(source_a, LINE_WORDS);
  total += checksum(target, LINE_WORDS * 2);
  combine(source_b, target, source_a);

  for (int round = 0; round < 2; round++) {
    gather(buffer, round == 1 ? target : source_b, 16);
    total += buffer[0] + buffer[7] - buffer[13] + buffer[15];
    insertion_sort(buffer, 16);
    total ^= buffer[round] + buffer[8 + round];
  }

  total += checksum(source_b, LINE_WORDS);
  result_sink = total;
  return 0;
}
