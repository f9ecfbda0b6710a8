/* Binary search on random data */

#include "runtime.h"

#define ELEMENTS 1024
#define SEARCHES 600

static int64_t data[ELEMENTS];

/* Return the first index whose value is not below the key */
NOINLINE static int64_t lower_bound(const int64_t *a, int64_t count, int64_t key)
{
  int64_t low = 0;
  int64_t high = count;

  while (low < high) {
    int64_t middle = low + ((high - low) >> 1);

    if (a[middle] < key)
      low = middle + 1;
    else
      high = middle;
  }
  return low;
}

int main(void)
{
  int64_t value = 0;
  uint64_t found = 0;
  uint64_t expected = 0;

  /* Build a strictly increasing array of even values */
  random_seed(0x5eed0004);
  for (int64_t i = 0; i < ELEMENTS; i++) {
    value += 2 + 2 * (int64_t)(random_next() & 7);
    data[i] = value;
  }

  /* Search for present keys and odd keys, which are never present */
  for (int64_t i = 0; i < SEARCHES; i++) {
    uint64_t pick = random_next();
    int64_t key;
    int64_t index;

    if (pick & 1) {
      key = data[(pick >> 1) % ELEMENTS];
      expected++;
    } else {
      key = (int64_t)((pick >> 1) % (uint64_t)(value + 2)) | 1;
    }
    index = lower_bound(data, ELEMENTS, key);
    if (index < ELEMENTS && data[index] == key)
      found++;
    if (index > 0 && data[index - 1] >= key)
      return 1;
  }
  if (found != expected)
    return 2;
  return 0;
}
