/* chan_est reference model: random numbers and seeds (chan_est specification,
 * "Verification"). xoshiro256** (Blackman and Vigna) seeded through splitmix64,
 * normal deviates by the polar Box-Muller method, the seed of a name by FNV-1a. */
#include <math.h>

#include "cem.h"

static cem_rng_t global_rng;

static uint64_t rotl64(uint64_t x, int k)
{
    return (x << k) | (x >> (64 - k));
}

static uint64_t splitmix64_next(uint64_t *state)
{
    uint64_t z;
    *state += 0x9e3779b97f4a7c15ull;
    z = *state;
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
}

void cem_rng_seed_state(cem_rng_t *rng, uint64_t seed)
{
    uint64_t sm = seed;
    int i;
    for (i = 0; i < 4; i++)
        rng->s[i] = splitmix64_next(&sm);
    rng->have_spare = 0;
    rng->spare = 0.0;
}

uint64_t cem_rng_next_state(cem_rng_t *rng)
{
    uint64_t *s = rng->s;
    const uint64_t result = rotl64(s[1] * 5u, 7) * 9u;
    const uint64_t t = s[1] << 17;
    s[2] ^= s[0];
    s[3] ^= s[1];
    s[1] ^= s[2];
    s[0] ^= s[3];
    s[2] ^= t;
    s[3] = rotl64(s[3], 45);
    return result;
}

double cem_rng_uniform_state(cem_rng_t *rng)
{
    return (double)(cem_rng_next_state(rng) >> 11) * (1.0 / 9007199254740992.0);
}

double cem_rng_gauss_state(cem_rng_t *rng)
{
    double u, v, s, f;
    if (rng->have_spare) {
        rng->have_spare = 0;
        return rng->spare;
    }
    do {
        u = 2.0 * cem_rng_uniform_state(rng) - 1.0;
        v = 2.0 * cem_rng_uniform_state(rng) - 1.0;
        s = u * u + v * v;
    } while (s >= 1.0 || s == 0.0);
    f = sqrt(-2.0 * log(s) / s);
    rng->spare = v * f;
    rng->have_spare = 1;
    return u * f;
}

unsigned int cem_seed(const char *name)
{
    uint32_t h = 2166136261u;
    const unsigned char *p = (const unsigned char *)name;
    if (!p)
        return h;
    while (*p) {
        h ^= (uint32_t)*p++;
        h *= 16777619u;
    }
    return (unsigned int)h;
}

void cem_rng_seed(unsigned int seed)
{
    cem_rng_seed_state(&global_rng, seed);
}

unsigned int cem_rng_u32(void)
{
    return (unsigned int)(cem_rng_next_state(&global_rng) >> 32);
}

int cem_rng_range(int lo, int hi)
{
    uint64_t span;
    if (hi <= lo)
        return lo;
    span = (uint64_t)((int64_t)hi - (int64_t)lo) + 1u;
    return (int)((int64_t)lo + (int64_t)(cem_rng_next_state(&global_rng) % span));
}

double cem_rng_uniform(void)
{
    return cem_rng_uniform_state(&global_rng);
}

double cem_rng_gauss(void)
{
    return cem_rng_gauss_state(&global_rng);
}
