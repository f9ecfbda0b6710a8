/* Open-addressing hash probe */

#include "runtime.h"

#define TABLE_BITS 10
#define TABLE_SIZE (1 << TABLE_BITS)
#define TABLE_MASK (TABLE_SIZE - 1)
#define INSERTS 560
#define LOOKUPS 1000

static uint64_t table[TABLE_SIZE];
static uint64_t inserted[INSERTS];

NOINLINE static uint64_t hash_key(uint64_t key)
{
  key ^= key >> 29;
  key *= 0xbf58476d1ce4e5b9ull;
  key ^= key >> 32;
  return key >> (64 - TABLE_BITS);
}

/* Insert a key and return the probes it took, or 0 if already present */
NOINLINE static uint64_t table_insert(uint64_t key)
{
  uint64_t slot = hash_key(key);
  uint64_t probes = 1;

  while (table[slot] != 0) {
    if (table[slot] == key)
      return 0;
    slot = (slot + 1) & TABLE_MASK;
    probes++;
  }
  table[slot] = key;
  return probes;
}

NOINLINE static uint64_t table_find(uint64_t key, uint64_t *probes)
{
  uint64_t slot = hash_key(key);

  for (;;) {
    uint64_t entry = table[slot];

    (*probes)++;
    if (entry == key)
      return 1;
    if (entry == 0)
      return 0;
    slot = (slot + 1) & TABLE_MASK;
  }
}

int main(void)
{
  uint64_t count = 0;
  uint64_t insert_probes = 0;
  uint64_t lookup_probes = 0;
  uint64_t expected = 0;
  uint64_t hits = 0;
  double load;
  double average;

  /* Fill the table with odd keys */
  random_seed(0x5eed0003);
  while (count < INSERTS) {
    uint64_t key = random_next() | 1;
    uint64_t probes = table_insert(key);

    if (probes != 0) {
      inserted[count++] = key;
      insert_probes += probes;
    }
  }

  /* Look up a mix of present keys and even keys, which are never present */
  for (uint64_t i = 0; i < LOOKUPS; i++) {
    uint64_t pick = random_next();
    uint64_t key;

    if (pick & 1) {
      key = inserted[(pick >> 1) % INSERTS];
      expected++;
    } else {
      key = pick;
    }
    hits += table_find(key, &lookup_probes);
  }
  if (hits != expected)
    return 1;

  /* Check the probe statistics for the load */
  load = (double)INSERTS / (double)TABLE_SIZE;
  average = (double)lookup_probes / (double)LOOKUPS;
  if (average < 1.0 || average > 1.0 / ((1.0 - load) * (1.0 - load)))
    return 2;
  if (insert_probes < INSERTS)
    return 3;
  return 0;
}
