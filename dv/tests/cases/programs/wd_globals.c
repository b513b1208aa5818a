// ============================================================================
// wd_globals.c  Small-data globals, thread-local data and FP stack traffic
// ============================================================================

#include <stdint.h>

long global_counter = 3;
int global_limit = 40;
short global_step = 7;
unsigned char global_mask = 0x5a;
long global_history[4];
__thread long thread_total = 11;
__thread int thread_calls = 1;

volatile double result_sink;

__attribute__((noinline)) static long bump(long amount) {
  global_counter += amount + global_step;
  global_step = (short)(global_step + (global_counter & 3));
  global_mask ^= (unsigned char)amount;
  thread_calls++;
  return global_counter ^ global_mask;
}

__attribute__((noinline)) static double weighted_mean(int count) {
  double samples[12];
  double weights[12];
  for (int i = 0; i < 12; i++) {
    samples[i] = (double)(global_counter % 97) + i * 0.5;
    weights[i] = 1.0 / (double)(i + 1);
  }
  double sum = 0.0;
  double weight = 0.0;
  for (int i = 0; i < count && i < 12; i++) {
    sum += samples[i] * weights[i];
    weight += weights[i];
  }
  return sum / weight;
}

int main(void) {
  double mean = 0.0;
  for (int i = 0; i < global_limit; i++) {
    long value = bump(i);
    global_history[i & 3] = value;
    thread_total += value & 0xff;
    if ((i & 7) == 0) mean += weighted_mean(4 + (i >> 3));
  }
  result_sink = mean + (double)(thread_total + thread_calls + global_history[1]);
  return 0;
}
