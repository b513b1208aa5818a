// ============================================================================
// wd_structs.c  Struct copies, by-value arguments and returns
// ============================================================================

#include <stdint.h>

struct vector4 {
  long x, y, z, w;
};

struct particle {
  struct vector4 position;
  struct vector4 velocity;
  int16_t charge;
  uint8_t kind;
  uint8_t flags;
  int32_t age;
};

volatile long result_sink;

__attribute__((noinline)) static struct vector4 vector_add(struct vector4 a, struct vector4 b) {
  struct vector4 sum = {a.x + b.x, a.y + b.y, a.z + b.z, a.w + b.w};
  return sum;
}

__attribute__((noinline)) static struct particle particle_step(struct particle p, long scale) {
  struct vector4 scaled = {p.velocity.x * scale, p.velocity.y * scale, p.velocity.z, p.velocity.w};
  p.position = vector_add(p.position, scaled);
  p.age++;
  if (p.position.x > 1000) {
    p.velocity.x = -p.velocity.x;
    p.flags |= 1;
  }
  p.charge = (int16_t)(p.charge - 1);
  return p;
}

__attribute__((noinline)) static long particle_energy(const struct particle *list, int count) {
  long energy = 0;
  for (int i = 0; i < count; i++) {
    struct particle copy = list[i];
    energy += copy.velocity.x * copy.velocity.x + copy.velocity.y * copy.velocity.y;
    energy += copy.charge * copy.kind + copy.age;
  }
  return energy;
}

__attribute__((noinline)) static void particle_swap(struct particle *a, struct particle *b) {
  struct particle hold = *a;
  *a = *b;
  *b = hold;
}

int main(void) {
  struct particle swarm[6];
  for (int i = 0; i < 6; i++) {
    struct particle seed = {{i, 2 * i, 3 * i, 1}, {7 - i, i + 1, 0, 0}, (int16_t)(100 - i), (uint8_t)i, 0, 0};
    swarm[i] = seed;
  }
  long total = 0;
  for (int step = 0; step < 6; step++) {
    for (int i = 0; i < 6; i++) swarm[i] = particle_step(swarm[i], step + 1);
    if (step & 1) particle_swap(&swarm[0], &swarm[5]);
    total += particle_energy(swarm, 6);
  }
  result_sink = total + swarm[3].position.x;
  return 0;
}
