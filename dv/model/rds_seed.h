/* Named seeds of the self-tests */

#ifndef RDS_SEED_H
#define RDS_SEED_H

#include <stdint.h>

typedef struct {
    uint64_t state;
} rng;

/* Hash a seed name into the generator's state */
static inline void rng_seed(rng *r, const char *name)
{
    uint64_t hash = 1469598103934665603ULL;

    for (; *name; name++) {
        hash ^= (unsigned char)*name;
        hash *= 1099511628211ULL;
    }
    r->state = hash;
}

static inline uint64_t rng_next(rng *r)
{
    uint64_t z = (r->state += 0x9E3779B97F4A7C15ULL);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
}

static inline int rng_range(rng *r, int low, int high)
{
    return low + (int)(rng_next(r) % (uint64_t)(high - low + 1));
}

#endif
