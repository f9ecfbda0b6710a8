/* Program runtime */

#ifndef RUNTIME_H
#define RUNTIME_H

#include <stdint.h>

#define NOINLINE __attribute__((noinline))

void random_seed(uint64_t seed);
uint64_t random_next(void);
uint64_t random_below(uint64_t limit);

#endif
