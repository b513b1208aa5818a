// ============================================================================
// wd_arrays.c  Stack arrays of every element size
// ============================================================================

#include <stdint.h>

volatile long result_sink;

__attribute__((noinline)) static void matrix_multiply(const int32_t a[6][6], const int32_t b[6][6],
                                                      int32_t product[6][6]) {
  for (int row = 0; row < 6; row++)
    for (int column = 0; column < 6; column++) {
      int32_t sum = 0;
      for (int k = 0; k < 6; k++) sum += a[row][k] * b[k][column];
      product[row][column] = sum;
    }
}

__attribute__((noinline)) static int text_score(const char *text) {
  char buffer[40];
  int length = 0;
  while (text[length] != 0 && length < 39) {
    char letter = text[length];
    buffer[length] = (letter >= 'a' && letter <= 'z') ? (char)(letter - 32) : letter;
    length++;
  }
  buffer[length] = 0;
  int score = 0;
  for (int i = 0; i < length; i++) score = score * 31 + (signed char)buffer[i];
  return score;
}

__attribute__((noinline)) static long histogram(const int16_t *samples, int count) {
  uint16_t bins[16] = {0};
  for (int i = 0; i < count; i++) bins[(uint16_t)samples[i] & 15]++;
  long weighted = 0;
  for (int i = 0; i < 16; i++) weighted += (long)bins[i] * (i - 8);
  return weighted;
}

int main(void) {
  int32_t a[6][6], b[6][6], product[6][6];
  int16_t samples[64];
  for (int i = 0; i < 6; i++)
    for (int j = 0; j < 6; j++) {
      a[i][j] = i - j;
      b[i][j] = i * j + 1;
    }
  matrix_multiply(a, b, product);
  for (int i = 0; i < 64; i++) samples[i] = (int16_t)(i * 37 - 900);
  long total = 0;
  for (int i = 0; i < 6; i++) total += product[i][5 - i];
  total += text_score("stack caches keep locals close");
  total += histogram(samples, 64);
  result_sink = total;
  return 0;
}
