typedef unsigned long u64;

static volatile u64 sink;

__attribute__((noinline)) static u64 mix(u64 x) {
  x ^= x >> 7;
  x *= 0x9e3779b97f4a7c15ul;
  return x ^ (x >> 11);
}

__attribute__((noinline)) static u64 deep(unsigned depth, u64 acc) {
  if (depth == 0) {
    return mix(acc);
  }
  acc = deep(depth - 1, acc + depth);
  return acc ^ depth;
}

__attribute__((noinline)) static u64 leaf_a(u64 x) { return x + 3; }
__attribute__((noinline)) static u64 leaf_b(u64 x) { return x * 5; }
__attribute__((noinline)) static u64 leaf_c(u64 x) { return x ^ 0x55; }
__attribute__((noinline)) static u64 leaf_d(u64 x) { return (x << 1) | 1; }

static u64 (*const leaves[4])(u64) = {leaf_a, leaf_b, leaf_c, leaf_d};

__attribute__((noinline)) static u64 tree(unsigned level, u64 seed) {
  if (level == 0) {
    return leaves[seed & 3](seed);
  }
  u64 left = tree(level - 1, mix(seed));
  u64 right = tree(level - 1, seed + left);
  if ((left ^ right) & 1) {
    return left + right;
  }
  return left - right;
}

int main(void) {
  u64 acc = 1;
  for (unsigned round = 0; round < 6; round++) {
    acc += tree(7, acc + round);
    acc ^= deep(44 + (round & 3), acc);
  }
  sink = acc;
  return 0;
}
