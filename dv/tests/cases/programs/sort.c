/* Quicksort on random data */

#include "runtime.h"

#define ELEMENTS 600
#define SMALL_RANGE 12

static int64_t data[ELEMENTS];

NOINLINE static void insertion_sort(int64_t *a, int64_t count)
{
  for (int64_t i = 1; i < count; i++) {
    int64_t value = a[i];
    int64_t j = i;

    while (j > 0 && a[j - 1] > value) {
      a[j] = a[j - 1];
      j--;
    }
    a[j] = value;
  }
}

/* Pick the median of the first, middle and last elements */
NOINLINE static int64_t median_of_three(int64_t a, int64_t b, int64_t c)
{
  if (a < b) {
    if (b < c)
      return b;
    return a < c ? c : a;
  } else {
    if (a < c)
      return a;
    return b < c ? c : b;
  }
}

NOINLINE static void quick_sort(int64_t *a, int64_t count)
{
  while (count > SMALL_RANGE) {
    int64_t pivot = median_of_three(a[0], a[count / 2], a[count - 1]);
    int64_t low = 0;
    int64_t high = count - 1;

    /* Partition around the pivot value */
    while (low <= high) {
      while (a[low] < pivot)
        low++;
      while (a[high] > pivot)
        high--;
      if (low <= high) {
        int64_t swap = a[low];
        a[low] = a[high];
        a[high] = swap;
        low++;
        high--;
      }
    }

    /* Recurse on the smaller side to bound the stack */
    if (high + 1 < count - low) {
      quick_sort(a, high + 1);
      a += low;
      count -= low;
    } else {
      quick_sort(a + low, count - low);
      count = high + 1;
    }
  }
  insertion_sort(a, count);
}

int main(void)
{
  uint64_t sum = 0;
  uint64_t mix = 0;
  uint64_t below = 0;
  uint64_t above = 0;

  /* Fill with random values */
  random_seed(0x5eed0001);
  for (int64_t i = 0; i < ELEMENTS; i++) {
    data[i] = (int64_t)random_below(100000);
    sum += (uint64_t)data[i];
    mix ^= (uint64_t)data[i] * 0x9e3779b1u;
  }

  quick_sort(data, ELEMENTS);

  /* Check order and contents */
  for (int64_t i = 0; i < ELEMENTS; i++) {
    if (i > 0 && data[i - 1] > data[i])
      return 1;
    sum -= (uint64_t)data[i];
    mix ^= (uint64_t)data[i] * 0x9e3779b1u;
  }
  if (sum != 0 || mix != 0)
    return 2;

  /* Split the sorted values around the midpoint */
  random_seed(0x5eed0002);
  for (int64_t i = 0; i < ELEMENTS; i++) {
    int64_t probe = data[random_below(ELEMENTS)];

    if (probe < 50000)
      below += (uint64_t)probe;
    else
      above ^= (uint64_t)probe;
  }
  if (below == 0 || above == 0)
    return 3;
  return 0;
}
