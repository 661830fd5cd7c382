/* fft_framer reference model: dump of windows for the NumPy cross-check
 * (ff_model_numpy). For each seed name given: random OFDM at full scale and backed
 * off (derotated by a random offset, forward and inverse), a tone, an impulse and
 * random loaded values; per window its loaded values, the bit-true bins with the
 * exponent and shifts, and the double-precision DFT. Then a generated frame through
 * the block model: its four windows with their start, offset, too-old flag, 12-bit
 * input taken from the frame at the model's start, and the model's bins. */
#include <stdio.h>

#include "ffm.h"

static void emit(const char *name, const char *what, int inverse, int cfo, long long d0)
{
    int n, s;
    printf("window %s %s inverse %d cfo %d d0 %lld exp %d sqnr %.6f shifts", name, what, inverse,
           cfo, d0, ffm_fft_exp(0), ffm_fft_sqnr(0));
    for (s = 0; s < FFM_LOG2; s++)
        printf(" %d", ffm_fft_shift(0, s));
    printf("\n");
    for (n = 0; n < FFM_N; n++) {
        int oi, oq;
        double re, im;
        ffm_fft_get(0, n, &oi, &oq);
        ffm_fft_ref(0, n, &re, &im);
        printf("%d %d %d %d %d %.6f %.6f\n", n, ffm_gen_i(n), ffm_gen_q(n), oi, oq, re, im);
    }
}

/* 12-bit input x, derotated into slot 0; prints x (not y), the script derotates */
static void ofdm_case(const char *name, const char *what, double backoff, int inverse)
{
    int cfo = ffm_rng_range(-524288, 524287), n;
    long long d0 = ffm_rng_range(-1024, 60000);
    ffm_gen_ofdm12(backoff);
    for (n = 0; n < FFM_N; n++) {
        int yi, yq;
        ffm_rotate(ffm_gen_i(n), ffm_gen_q(n), ffm_phase(cfo, d0 + n), &yi, &yq);
        ffm_fft_put(0, n, yi, yq);
    }
    ffm_fft_run(0, inverse);
    emit(name, what, inverse, cfo, d0);
}

static void load_case(const char *name, const char *what, int inverse)
{
    int n;
    for (n = 0; n < FFM_N; n++)
        ffm_fft_put(0, n, ffm_gen_i(n), ffm_gen_q(n));
    ffm_fft_run(0, inverse);
    emit(name, what, inverse, 0, 0);
}

/* A frame through the block model (two references, two payload symbols), with the
 * cyclic prefix and back-off of the name's turn: the geometry, the too-old rule and the
 * derotation of every window are checked again by the script. */
static void frame_case(const char *name, int turn)
{
    static const int cps[8] = {128, 0, 496, 128, 5, 300, 128, 488};
    int cp = cps[turn % 8];
    int bo = turn % 3 == 2 ? ffm_rng_range(0, FFM_CP_BACKOFF_MAX) : FFM_CP_BACKOFF;
    int cfo = ffm_rng_range(-524288, 524287), inv = ffm_rng_range(0, 1);
    int len = ffm_gen_frame(ffm_seed(name), 30.0, ffm_rng_uniform() * 7.0 - 3.5, 12.0, 1500, 2,
                            3, cp);
    int s0 = ffm_gen_boundary() + FFM_N + cp, n, w, s;
    ffm_blk_config(16, cp, bo);
    for (n = 0; n <= s0; n++)
        ffm_blk_sample(ffm_gen_i(n), ffm_gen_q(n));
    ffm_blk_pulse(1, cfo, 1, 2, 2, inv);
    for (; n < len; n++)
        ffm_blk_sample(ffm_gen_i(n), ffm_gen_q(n));
    for (w = 0; w < ffm_blk_windows(); w++) {
        int kind, index, winv, start, phase, e, list, old;
        ffm_blk_win(w, &kind, &index, &winv, &start, &phase, &e, &list, &old);
        for (n = 0; n < FFM_N; n++) {
            int yi, yq;
            ffm_blk_loaded(w, n, &yi, &yq);
            ffm_fft_put(0, n, yi, yq);
        }
        ffm_fft_run(0, winv);
        printf("window %s frame inverse %d cfo %d d0 %lld exp %d sqnr %.6f shifts", name, winv, cfo,
               ffm_win_offset(kind, index, cp, bo), e, ffm_blk_sqnr(w));
        for (s = 0; s < FFM_LOG2; s++)
            printf(" %d", ffm_fft_shift(0, s));
        printf(" s0 %d start %d wkind %d windex %d cp %d backoff %d too_old %d\n", s0, start, kind,
               index, cp, bo, old);
        for (n = 0; n < FFM_N; n++) {
            int oi, oq;
            double re, im;
            ffm_blk_bin(w, n, &oi, &oq);
            ffm_fft_ref(0, n, &re, &im);
            printf("%d %d %d %d %d %.6f %.6f\n", n, ffm_gen_i(start + n), ffm_gen_q(start + n), oi,
                   oq, re, im);
        }
    }
}

int main(int argc, char **argv)
{
    int a;
    if (argc < 2) {
        fprintf(stderr, "usage: dump name ...\n");
        return 2;
    }
    for (a = 1; a < argc; a++) {
        ffm_rng_seed(ffm_seed(argv[a]));
        ofdm_case(argv[a], "ofdm-full-scale", 12.0, 0);
        ofdm_case(argv[a], "ofdm-backed-off", 42.0, 0);
        ofdm_case(argv[a], "ofdm-inverse", 12.0, 1);
        ffm_gen_tone16(ffm_rng_range(0, FFM_N - 1), 20000.0, ffm_rng_uniform() * 6.283);
        load_case(argv[a], "tone", ffm_rng_range(0, 1));
        ffm_gen_impulse16(ffm_rng_range(0, FFM_N - 1), ffm_rng_range(-23171, 23171),
                          ffm_rng_range(-23171, 23171));
        load_case(argv[a], "impulse", ffm_rng_range(0, 1));
        ffm_gen_random16(23171);
        load_case(argv[a], "random", ffm_rng_range(0, 1));
        frame_case(argv[a], a - 1);
    }
    return 0;
}
