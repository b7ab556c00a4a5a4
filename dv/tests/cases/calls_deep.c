/* Calls, returns and recursion deeper than the return stack */

typedef unsigned long word_t;

volatile word_t sink;

static word_t table[64];

__attribute__((noinline)) static word_t leaf(word_t value)
{
  sink = value;
  return value * 3 + 1;
}

__attribute__((noinline)) static word_t descend(int depth)
{
  word_t result;

  if (depth == 0) {
    return leaf(7);
  }
  result = descend(depth - 1);
  sink = result;
  return result + table[depth & 63];
}

__attribute__((noinline)) static word_t ping(int depth);

__attribute__((noinline)) static word_t pong(int depth)
{
  word_t result = ping(depth - 1);
  sink = result;
  return result ^ (word_t)depth;
}

__attribute__((noinline)) static word_t ping(int depth)
{
  word_t result;

  if (depth <= 0) {
    return leaf((word_t)depth);
  }
  result = pong(depth);
  sink = result;
  return result + 1;
}

__attribute__((noinline)) static word_t chain3(word_t value)
{
  return leaf(value) + 2;
}

__attribute__((noinline)) static word_t chain2(word_t value)
{
  return chain3(value) + leaf(value + 1);
}

__attribute__((noinline)) static word_t chain1(word_t value)
{
  return chain2(value) + chain3(value);
}

int main(void)
{
  word_t total = 0;
  int round;

  for (round = 0; round < 64; round++) {
    table[round] = (word_t)round * 5 + 1;
  }

  /* Recursion of 40 and 70 frames, past the 32-entry stack */
  for (round = 0; round < 6; round++) {
    total += descend(40);
    total += descend(70 - round);
  }

  /* Mutual recursion and shallow call chains in a loop */
  for (round = 0; round < 8; round++) {
    total += ping(36 + round);
  }
  for (round = 0; round < 200; round++) {
    total += chain1((word_t)round);
  }

  sink = total;
  return 0;
}
