/* volley-sync reference model: dump one generated frame and the model's sliding
 * P and R of every sample (R over WR = 128 samples coarse), in one configuration
 * from index 0 with t0 = 0, for the NumPy cross-check.
 * Usage: dump coarse|fine SEED_NAME [OUT_FILE] */
#include <stdio.h>
#include <string.h>

#include "vsm.h"
#include "vsm_internal.h"

#define DUMP_SNR_DB 30.0
#define DUMP_CFO 1.37
#define DUMP_RMS 300.0
#define DUMP_LEAD_IN 700
#define DUMP_PAYLOAD 2
#define DUMP_TAPS 3

static int sx12(int v)
{
    return (v & 0x800) ? (v & 0xFFF) - 4096 : (v & 0xFFF);
}

int main(int argc, char **argv)
{
    FILE *out = stdout;
    int fine, len, k;
    if (argc < 3 || (strcmp(argv[1], "coarse") != 0 && strcmp(argv[1], "fine") != 0)) {
        fprintf(stderr, "usage: %s coarse|fine SEED_NAME [OUT_FILE]\n", argv[0]);
        return 2;
    }
    fine = strcmp(argv[1], "fine") == 0;
    if (argc > 3) {
        out = fopen(argv[3], "w");
        if (!out) {
            fprintf(stderr, "%s: cannot write %s\n", argv[0], argv[3]);
            return 1;
        }
    }
    len = vsm_gen_frame(vsm_seed(argv[2]), DUMP_SNR_DB, DUMP_CFO, DUMP_RMS, DUMP_LEAD_IN, DUMP_PAYLOAD,
                        DUMP_TAPS);
    /* the detector's decisions are held so that one configuration runs over
     * the whole stream from the arm point */
    vsm_est_reset();
    vsm_est_test_hold(1);
    vsm_est_arm(128);
    vsm_est_test_restart(0, fine);
    fprintf(out, "# config %s lag %d win %d wr %d t0 0 samples %d seed %s boundary %d\n", argv[1],
            fine ? VSM_FINE_LAG : VSM_SHORT_LEN, fine ? VSM_FINE_WIN : VSM_SHORT_LEN,
            fine ? VSM_WR_FINE : VSM_WR_COARSE, len, argv[2], vsm_gen_boundary());
    fprintf(out, "# index i q p_re p_im r\n");
    for (k = 0; k < len; k++) {
        int w = vsm_gen_sample(k), n;
        long long p_re, p_im, r;
        n = vsm_est_push(sx12(w), sx12(w >> 12));
        if (n != k || !vsm_est_sliding(n, &p_re, &p_im, &r) || vsm_est_fine_of(n) != fine) {
            fprintf(stderr, "%s: sample %d did not run in the %s configuration\n", argv[0], k, argv[1]);
            return 1;
        }
        fprintf(out, "%d %d %d %lld %lld %lld\n", n, sx12(w), sx12(w >> 12), p_re, p_im, r);
    }
    if (out != stdout && fclose(out) != 0)
        return 1;
    return 0;
}
