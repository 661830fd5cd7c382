/* agc_loop reference model: the bench's analog gain stage and 12-bit ADC (specification,
 * "Control law", the analog gain stage the loop assumes) and the seeded test signals: a
 * complex tone with white noise, complex white Gaussian noise, OFDM-like frames, each
 * optionally with mains switching transients. xoshiro256** seeded through splitmix64. */
#include <math.h>
#include <stdint.h>

#include "agcm.h"

#define TWO_PI       6.283185307179586
#define CODES        64
#define CODE_REF     32
#define HOLD_SAMPLES 8
#define MOVE_SAMPLES 40
/* OFDM-like frames: a preamble of four 64-sample short symbols (every eighth bin of
 * +-1 .. +-12 of 64), then 4 .. 16 symbols of 512 samples with a 64-sample cyclic prefix on
 * the subcarriers +-1 .. +-200, QPSK drawn per symbol; frames follow back to back. */
#define OFDM_N       512
#define OFDM_LOG2    9
#define OFDM_CP      64
#define OFDM_ACTIVE  200
#define SHORT_LEN    64
#define SHORT_ACTIVE 12
#define SHORT_REPS   4
#define FRAME_MIN    4
#define FRAME_MAX    16
#define BUF_LEN      (OFDM_N + OFDM_CP)
/* Mains switching transients, the classes of volley_sync's generator, levels of peak power
 * over the signal's mean power. */
#define TR_IMPULSE   0
#define TR_RINGING   1
#define TR_BURST     2
#define TR_MAX_LEN   4096
#define TR_JITTER    8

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
    int kind;
    /* OFDM: the symbol (or preamble) being sent, unit mean power, and the frame's count */
    double sym_re[SHORT_REPS * SHORT_LEN > BUF_LEN ? SHORT_REPS * SHORT_LEN : BUF_LEN];
    double sym_im[SHORT_REPS * SHORT_LEN > BUF_LEN ? SHORT_REPS * SHORT_LEN : BUF_LEN];
    int sym_len, sym_pos, syms_left;
    long long n_frames, n_symbols;
    /* transients: period (0 none), level offset, the one in progress and the next start */
    int tr_period, tr_classes;
    double tr_offset_db;
    double tr_re[TR_MAX_LEN], tr_im[TR_MAX_LEN];
    int tr_len, tr_pos, tr_wait, tr_last;
    long long tr_count;
    int tr_class_count[3];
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

/* In-place radix-2 inverse transform of OFDM_N points, unscaled: x[n] = sum X[k] e^(+j 2 pi k n / N). */
static void ifft(double *re, double *im)
{
    int idx, rev, bit, span;
    for (idx = 0, rev = 0; idx < OFDM_N; idx++) {
        if (idx < rev) {
            double tr = re[idx], ti = im[idx];
            re[idx] = re[rev];
            im[idx] = im[rev];
            re[rev] = tr;
            im[rev] = ti;
        }
        for (bit = OFDM_N >> 1; bit && (rev & bit); bit >>= 1)
            rev ^= bit;
        rev |= bit;
    }
    for (span = 1; span < OFDM_N; span <<= 1) {
        for (idx = 0; idx < OFDM_N; idx += 2 * span) {
            int k;
            for (k = 0; k < span; k++) {
                double ang = TWO_PI * k / (2.0 * span);
                double wr = cos(ang), wi = sin(ang);
                double xr = re[idx + k + span] * wr - im[idx + k + span] * wi;
                double xi = re[idx + k + span] * wi + im[idx + k + span] * wr;
                re[idx + k + span] = re[idx + k] - xr;
                im[idx + k + span] = im[idx + k] - xi;
                re[idx + k] += xr;
                im[idx + k] += xi;
            }
        }
    }
}

/* A QPSK spectrum on bins +-1 .. +-active, every spacing-th bin, transformed and scaled to
 * unit mean power over the period. */
static void ofdm_spectrum(double *re, double *im, int active, int spacing)
{
    double scale = 1.0 / sqrt(2.0 * active);
    int idx, sub;
    for (idx = 0; idx < OFDM_N; idx++)
        re[idx] = im[idx] = 0.0;
    for (sub = -active; sub <= active; sub++) {
        uint64_t draw;
        int bin;
        if (sub == 0)
            continue;
        draw = rng_next(&chan.rng);
        bin = (sub * spacing + OFDM_N) % OFDM_N;
        re[bin] = (draw >> 63) ? -1.0 : 1.0;
        im[bin] = ((draw >> 62) & 1u) ? -1.0 : 1.0;
    }
    ifft(re, im);
    for (idx = 0; idx < OFDM_N; idx++) {
        re[idx] *= scale * 0.70710678118654752;
        im[idx] *= scale * 0.70710678118654752;
    }
}

/* The next symbol of the OFDM-like stream: a new frame's preamble, or a payload symbol. */
static void ofdm_next(void)
{
    double re[OFDM_N], im[OFDM_N];
    int idx;
    if (chan.syms_left == 0) {
        ofdm_spectrum(re, im, SHORT_ACTIVE, OFDM_N / SHORT_LEN);
        for (idx = 0; idx < SHORT_REPS * SHORT_LEN; idx++) {
            chan.sym_re[idx] = re[idx % SHORT_LEN];
            chan.sym_im[idx] = im[idx % SHORT_LEN];
        }
        chan.sym_len = SHORT_REPS * SHORT_LEN;
        chan.syms_left = FRAME_MIN + (int)(rng_next(&chan.rng) % (FRAME_MAX - FRAME_MIN + 1));
        chan.n_frames++;
    } else {
        ofdm_spectrum(re, im, OFDM_ACTIVE, 1);
        for (idx = 0; idx < BUF_LEN; idx++) {
            chan.sym_re[idx] = re[(idx + OFDM_N - OFDM_CP) % OFDM_N];
            chan.sym_im[idx] = im[(idx + OFDM_N - OFDM_CP) % OFDM_N];
        }
        chan.sym_len = BUF_LEN;
        chan.syms_left--;
        chan.n_symbols++;
    }
    chan.sym_pos = 0;
}

static double uniform_in(double low, double high)
{
    return low + (high - low) * rng_uniform(&chan.rng);
}

/* The waveform of the next transient, relative to the signal's rms (1.0): class drawn
 * uniformly, then its level, length or tau, frequency and phase, as in volley_sync's
 * generator (its model chapter, "Mains switching transients"). */
static void transient_make(void)
{
    int allowed[3], n_allowed = 0, idx_cls, cls;
    for (idx_cls = 0; idx_cls < 3; idx_cls++)
        if (chan.tr_classes & (1 << idx_cls))
            allowed[n_allowed++] = idx_cls;
    cls = allowed[rng_next(&chan.rng) % (uint64_t)n_allowed];
    double level_db, amp, phase, tau, freq;
    int idx, len;
    chan.tr_class_count[cls]++;
    if (cls == TR_IMPULSE) {
        level_db = uniform_in(20.0, 50.0) + chan.tr_offset_db;
        amp = pow(10.0, level_db / 20.0);
        len = 1 + (int)(rng_next(&chan.rng) % 8);
        phase = TWO_PI * rng_uniform(&chan.rng);
        for (idx = 0; idx < len; idx++) {
            chan.tr_re[idx] = amp * cos(phase);
            chan.tr_im[idx] = amp * sin(phase);
        }
    } else if (cls == TR_RINGING) {
        level_db = uniform_in(10.0, 40.0) + chan.tr_offset_db;
        amp = pow(10.0, level_db / 20.0);
        tau = 4.0 * pow(256.0 / 4.0, rng_uniform(&chan.rng));
        freq = uniform_in(-0.4, 0.4);
        phase = TWO_PI * rng_uniform(&chan.rng);
        len = amp > 1.0 ? (int)ceil(tau * log(amp)) : 1;
        if (len > TR_MAX_LEN)
            len = TR_MAX_LEN;
        for (idx = 0; idx < len; idx++) {
            double env = amp * exp(-idx / tau);
            chan.tr_re[idx] = env * cos(TWO_PI * freq * idx + phase);
            chan.tr_im[idx] = env * sin(TWO_PI * freq * idx + phase);
        }
    } else {
        double sigma;
        level_db = uniform_in(10.0, 40.0) + chan.tr_offset_db;
        sigma = pow(10.0, level_db / 20.0) / sqrt(2.0);
        len = (int)lround(16.0 * pow(1000.0 / 16.0, rng_uniform(&chan.rng)));
        for (idx = 0; idx < len; idx++) {
            chan.tr_re[idx] = sigma * rng_gauss(&chan.rng);
            chan.tr_im[idx] = sigma * rng_gauss(&chan.rng);
        }
    }
    chan.tr_len = len;
    chan.tr_pos = 0;
    chan.tr_count++;
}

static int transient_wait(void)
{
    return chan.tr_period + (int)(rng_next(&chan.rng) % (2 * TR_JITTER + 1)) - TR_JITTER;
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
    chan.kind = AGCM_SIG_TONE;
    chan.sym_len = chan.sym_pos = chan.syms_left = 0;
    chan.n_frames = chan.n_symbols = 0;
    chan.tr_period = 0;
    chan.tr_classes = 7;
    chan.tr_offset_db = 0.0;
    chan.tr_len = chan.tr_pos = chan.tr_wait = chan.tr_last = 0;
    chan.tr_count = 0;
    chan.tr_class_count[0] = chan.tr_class_count[1] = chan.tr_class_count[2] = 0;
}

int agcm_chan_signal(int kind)
{
    if (kind < AGCM_SIG_TONE || kind > AGCM_SIG_OFDM)
        return 0;
    chan.kind = kind;
    chan.sym_len = chan.sym_pos = chan.syms_left = 0;
    return 1;
}

void agcm_chan_transient_classes(int mask)
{
    chan.tr_classes = (mask & 7) ? (mask & 7) : 7;
}

void agcm_chan_transients(int period, double offset_db)
{
    chan.tr_period = period > 2 * TR_JITTER ? period : 0;
    chan.tr_offset_db = offset_db;
    chan.tr_len = chan.tr_pos = 0;
    chan.tr_wait = chan.tr_period ? transient_wait() : 0;
}

long long agcm_chan_count(int what)
{
    switch (what) {
    case AGCM_COUNT_FRAMES:
        return chan.n_frames;
    case AGCM_COUNT_SYMBOLS:
        return chan.n_symbols;
    case AGCM_COUNT_TRANSIENTS:
        return chan.tr_count;
    case AGCM_COUNT_IMPULSES:
    case AGCM_COUNT_RINGINGS:
    case AGCM_COUNT_BURSTS:
        return chan.tr_class_count[what - AGCM_COUNT_IMPULSES];
    default:
        return -1;
    }
}

int agcm_chan_in_transient(void)
{
    return chan.tr_last;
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

/* The next sample of the signal at the ADC: mean power 10^((level + gain) / 10), of which
 * the tone or the OFDM stream carries 1 / (1 + 10^(-snr / 10)) and white noise the rest; plain
 * noise carries all of it. A transient adds on top, scaled to the signal's rms. */
int agcm_chan_sample(void)
{
    static double cached_db = NAN, cached_snr = NAN, power, amp, sigma;
    double gain = stage_advance();
    double re, im;
    /* pow and sqrt only when the level, the gain or the SNR moved */
    if (chan.level_db + gain != cached_db || chan.snr_db != cached_snr) {
        double noise_ratio = pow(10.0, -chan.snr_db / 10.0);
        cached_db = chan.level_db + gain;
        cached_snr = chan.snr_db;
        power = pow(10.0, cached_db / 10.0);
        amp = sqrt(power / (1.0 + noise_ratio));
        sigma = sqrt(power * noise_ratio / (1.0 + noise_ratio) / 2.0); /* per rail */
    }
    if (chan.kind == AGCM_SIG_NOISE) {
        double rail = sqrt(power / 2.0);
        re = rail * rng_gauss(&chan.rng);
        im = rail * rng_gauss(&chan.rng);
    } else if (chan.kind == AGCM_SIG_OFDM) {
        if (chan.sym_pos >= chan.sym_len)
            ofdm_next();
        re = amp * chan.sym_re[chan.sym_pos] + sigma * rng_gauss(&chan.rng);
        im = amp * chan.sym_im[chan.sym_pos] + sigma * rng_gauss(&chan.rng);
        chan.sym_pos++;
    } else {
        re = amp * cos(chan.phase) + sigma * rng_gauss(&chan.rng);
        im = amp * sin(chan.phase) + sigma * rng_gauss(&chan.rng);
        chan.phase = fmod(chan.phase + TWO_PI * chan.freq, TWO_PI);
    }
    chan.tr_last = 0;
    if (chan.tr_period) {
        if (chan.tr_pos >= chan.tr_len) {
            if (--chan.tr_wait <= 0) {
                transient_make();
                chan.tr_wait = transient_wait();
            }
        }
        if (chan.tr_pos < chan.tr_len) {
            double rms = sqrt(power);
            re += rms * chan.tr_re[chan.tr_pos];
            im += rms * chan.tr_im[chan.tr_pos];
            chan.tr_pos++;
            chan.tr_last = 1;
        }
    }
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
