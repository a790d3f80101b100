typedef unsigned long u64;

static volatile u64 sink;

__attribute__((noinline)) static u64 op_add(u64 x, u64 y) { return x + y; }
__attribute__((noinline)) static u64 op_sub(u64 x, u64 y) { return x - y; }
__attribute__((noinline)) static u64 op_xor(u64 x, u64 y) { return x ^ y; }
__attribute__((noinline)) static u64 op_rol(u64 x, u64 y) { return (x << (y & 63)) | (x >> (-y & 63)); }
__attribute__((noinline)) static u64 op_mul(u64 x, u64 y) { return x * (y | 1); }
__attribute__((noinline)) static u64 op_min(u64 x, u64 y) { return x < y ? x : y; }

static u64 (*const table[6])(u64, u64) = {op_add, op_sub, op_xor, op_rol, op_mul, op_min};

// bytecode interpreter: a dense switch compiles to a jump table
__attribute__((noinline)) static u64 interpret(const unsigned char *code, unsigned length, u64 acc) {
  u64 reg = 7;
  for (unsigned pc = 0; pc < length; pc++) {
    switch (code[pc]) {
      case 0: acc += reg; break;
      case 1: acc -= reg >> 1; break;
      case 2: reg = acc ^ 0x5bd1e995; break;
      case 3: acc = (acc << 3) | (acc >> 61); break;
      case 4: reg += 11; break;
      case 5: acc ^= reg * 3; break;
      case 6: reg = (reg >> 2) + acc; break;
      case 7: acc = acc * 0x9e3779b9 + 1; break;
      default: acc = ~acc; break;
    }
  }
  return acc ^ reg;
}

// calls through the function table, with a repeating and a random selector
__attribute__((noinline)) static u64 dispatch(u64 seed, unsigned count) {
  u64 acc = seed;
  for (unsigned i = 0; i < count; i++) {
    unsigned pattern = i % 6;
    acc = table[pattern](acc, i);
    seed ^= seed << 13;
    seed ^= seed >> 7;
    seed ^= seed << 17;
    acc = table[seed % 6](acc, seed);
  }
  return acc;
}

static unsigned char program[64];

int main(void) {
  // one short program with a fixed opcode pattern, one with a random one
  u64 state = 0x2545f4914f6cdd1dul;
  for (unsigned i = 0; i < 32; i++) program[i] = (unsigned char)(i % 9);
  for (unsigned i = 32; i < 64; i++) {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    program[i] = (unsigned char)(state % 9);
  }

  u64 acc = 1;
  for (unsigned round = 0; round < 40; round++) {
    acc += interpret(program, 32, acc);
    acc += interpret(program + 32, 32, acc + round);
    acc ^= dispatch(acc | 1, 24);
  }
  sink = acc;
  return 0;
}
