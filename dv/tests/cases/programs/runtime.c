/* Fixed-seed random numbers */

#include "runtime.h"

static uint64_t random_state = 0x9e3779b97f4a7c15ull;

void random_seed(uint64_t seed)
{
  random_state = seed ? seed : 0x9e3779b97f4a7c15ull;
}

/* Step xorshift64* */
NOINLINE uint64_t random_next(void)
{
  uint64_t x = random_state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  random_state = x;
  return x * 0x2545f4914f6cdd1dull;
}

NOINLINE uint64_t random_below(uint64_t limit)
{
  return (random_next() >> 11) % limit;
}
