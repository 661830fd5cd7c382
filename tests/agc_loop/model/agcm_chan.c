/* agc_loop reference model: the bench's analog gain stage and 12-bit ADC (specification,
 * "Control law", the analog gain stage the loop assumes) and the seeded test signal, a
 * complex tone with white noise. xoshiro256** seeded through splitmix64; names by FNV-1a. */
#include <math.h>
#include <stdint.h>

#include "agcm.h"

#define TWO_PI       6.283185307179586
#define CODES        64
#define CODE_REF     32
#define HOLD_SAMPLES 8
#define MOVE_SAMPLES 40

typedef struct {
    uint64_t s[4];
    int have_spare;
    double spare;
} rng_t;

typedef struct {
    rng_t rng;
    double gain_db[CODES]; /* G(code) - G(32) */
    double level_db, snr_db;
    double freq, phase;
    /* transition of the stage: from_db until hold runs out, then linear to to_db */
    double from_db, to_db, now_db;
    int hold_left, move_done, moving, code;
} chan_t;

static chan_t chan;

unsigned int agcm_seed(const char *name)
{
    uint32_t hash = 2166136261u;
    for (; *name; name++) {
        hash ^= (uint8_t)*name;
        hash *= 16777619u;
    }
    return hash;
}

static uint64_t rotl64(uint64_t x, int k)
{
    return (x << k) | (x >> (64 - k));
}

static void rng_seed(rng_t *rng, uint64_t seed)
{
    uint64_t sm = seed;
    int idx;
    for (idx = 0; idx < 4; idx++) {
        uint64_t z;
        sm += 0x9e3779b97f4a7c15ull;
        z = sm;
        z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
        z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
        rng->s[idx] = z ^ (z >> 31);
    }
    rng->have_spare = 0;
    rng->spare = 0.0;
}

static uint64_t rng_next(rng_t *rng)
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

static double rng_uniform(rng_t *rng)
{
    return (double)(rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

static double rng_gauss(rng_t *rng)
{
    double u, v, s, f;
    if (rng->have_spare) {
        rng->have_spare = 0;
        return rng->spare;
    }
    do {
        u = 2.0 * rng_uniform(rng) - 1.0;
        v = 2.0 * rng_uniform(rng) - 1.0;
        s = u * u + v * v;
    } while (s >= 1.0 || s == 0.0);
    f = sqrt(-2.0 * log(s) / s);
    rng->spare = v * f;
    rng->have_spare = 1;
    return u * f;
}

void agcm_chan_init(unsigned int seed, double gain_err, int gain_code, double level_db, double snr_db)
{
    double step[CODES];
    int code;
    rng_seed(&chan.rng, seed);
    /* One-code step c -> c+1 is 1 dB x (1 + g_c), g_c uniform in [-gain_err, +gain_err]. */
    for (code = 0; code < CODES - 1; code++)
        step[code] = 1.0 + gain_err * (2.0 * rng_uniform(&chan.rng) - 1.0);
    chan.gain_db[CODE_REF] = 0.0;
    for (code = CODE_REF + 1; code < CODES; code++)
        chan.gain_db[code] = chan.gain_db[code - 1] + step[code - 1];
    for (code = CODE_REF - 1; code >= 0; code--)
        chan.gain_db[code] = chan.gain_db[code + 1] - step[code];
    chan.freq = rng_uniform(&chan.rng) - 0.5; /* cycles per sample */
    chan.phase = TWO_PI * rng_uniform(&chan.rng);
    chan.level_db = level_db;
    chan.snr_db = snr_db;
    chan.code = gain_code & 63;
    chan.now_db = chan.from_db = chan.to_db = chan.gain_db[chan.code];
    chan.hold_left = 0;
    chan.move_done = 0;
    chan.moving = 0;
}

void agcm_chan_level(double level_db)
{
    chan.level_db = level_db;
}

void agcm_chan_gain(int gain_code)
{
    chan.code = gain_code & 63;
    chan.from_db = chan.now_db;
    chan.to_db = chan.gain_db[chan.code];
    chan.hold_left = HOLD_SAMPLES;
    chan.move_done = 0;
    chan.moving = 1;
}

/* The stage's gain for the next sample: old gain for 8 samples after gain_upd_o, then a
 * linear move in dB reaching the new gain with the 48th sample. */
static double stage_advance(void)
{
    if (chan.moving) {
        if (chan.hold_left > 0) {
            chan.hold_left--;
        } else {
            chan.move_done++;
            chan.now_db = chan.from_db + (chan.to_db - chan.from_db) * chan.move_done / MOVE_SAMPLES;
            if (chan.move_done >= MOVE_SAMPLES) {
                chan.now_db = chan.to_db;
                chan.moving = 0;
            }
        }
    }
    return chan.now_db;
}

static int adc(double value)
{
    double r = floor(value + 0.5);
    if (r < -2048.0)
        return -2048;
    if (r > 2047.0)
        return 2047;
    return (int)r;
}

int agcm_chan_sample(void)
{
    double gain = stage_advance();
    double power = pow(10.0, (chan.level_db + gain) / 10.0);
    double noise_ratio = pow(10.0, -chan.snr_db / 10.0);
    double amp = sqrt(power / (1.0 + noise_ratio));
    double sigma = sqrt(power * noise_ratio / (1.0 + noise_ratio) / 2.0); /* per rail */
    double re = amp * cos(chan.phase) + sigma * rng_gauss(&chan.rng);
    double im = amp * sin(chan.phase) + sigma * rng_gauss(&chan.rng);
    chan.phase = fmod(chan.phase + TWO_PI * chan.freq, TWO_PI);
    return (adc(re) & 0xfff) | (adc(im) & 0xfff) << 12;
}

int agcm_chan_sample_of(int smp_i, int smp_q, double offset_db)
{
    double scale = pow(10.0, (offset_db + stage_advance()) / 20.0);
    return (adc(smp_i * scale) & 0xfff) | (adc(smp_q * scale) & 0xfff) << 12;
}

double agcm_chan_gain_db(int gain_code)
{
    return chan.gain_db[gain_code & 63];
}

double agcm_chan_now_db(void)
{
    return chan.now_db;
}

double agcm_chan_true_db(void)
{
    return chan.level_db + chan.now_db;
}

double agcm_chan_settled_db(int gain_code)
{
    return chan.level_db + chan.gain_db[gain_code & 63];
}

int agcm_chan_moving(void)
{
    return chan.moving;
}
