/* Low-threshold false captures of the bit-true estimator: frames at 30 dB armed with
 * thresh_i = 112 (0.44), where a noise crossing in the lead-in can place the fine
 * window so that its edge catches the flank of the true fine peak. Expects no capture
 * whose boundary is away from the frame (more than 64 samples from the truth); the
 * case name prefix is in tests/cases/model_false_alarm.txt. */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "vsm.h"

#define THRESH 112
#define SNR_DB 30.0
#define RMS_LSB 300.0
#define N_PAYLOAD 2
#define TIMING_TOL 8
#define AWAY 64 /* a boundary this far from the truth is not the frame's */
#define N_FRAMES 300

static int sx12(int v)
{
    v &= 0xFFF;
    return v >= 2048 ? v - 4096 : v;
}

int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : "tests/cases/model_false_alarm.txt";
    char prefix[256] = "";
    char line[256];
    int n, wrong = 0, missed = 0, good = 0, late = 0;
    FILE *f = fopen(path, "r");
    if (!f) {
        printf("TEST FAILED: cannot open %s\n", path);
        return 1;
    }
    while (fgets(line, sizeof line, f)) {
        if (line[0] == '#' || line[0] == '\n')
            continue;
        line[strcspn(line, "\r\n")] = '\0';
        snprintf(prefix, sizeof prefix, "%s", line);
        break;
    }
    fclose(f);
    if (!prefix[0]) {
        printf("TEST FAILED: no case name in %s\n", path);
        return 1;
    }
    for (n = 0; n < N_FRAMES; n++) {
        char name[300], key[340];
        int len, k, lead_in, taps, b, truth;
        double cfo;
        snprintf(name, sizeof name, "%s-%03d", prefix, n);
        snprintf(key, sizeof key, "%s/lead-in", name);
        lead_in = 300 + (int)(vsm_seed(key) % 1201);
        snprintf(key, sizeof key, "%s/taps", name);
        taps = 1 + (int)(vsm_seed(key) % 3);
        snprintf(key, sizeof key, "%s/cfo", name);
        cfo = -3.5 + 7.0 * (double)vsm_seed(key) / 4294967296.0;
        len = vsm_gen_frame(vsm_seed(name), SNR_DB, cfo, RMS_LSB, lead_in, N_PAYLOAD, taps);
        vsm_est_reset();
        vsm_est_arm(THRESH);
        for (k = 0; k < len; k++) {
            int w = vsm_gen_sample(k);
            vsm_est_push(sx12(w), sx12(w >> 12));
        }
        b = vsm_est_boundary();
        truth = vsm_gen_boundary();
        if (b < 0) {
            missed++;
            printf("miss  %s: no capture (truth B %d)\n", name, truth);
        } else if (abs(b - truth) > AWAY) {
            wrong++;
            printf("wrong %s: B %d, truth %d (%+d), coarse maximum %d, edge flag %d\n", name, b,
                   truth, b - truth, vsm_est_peak(), (vsm_est_byte(1) >> 2) & 1);
        } else if (abs(b - truth) > TIMING_TOL) {
            late++;
            printf("timing %s: B %d, truth %d (%+d)\n", name, b, truth, b - truth);
        } else {
            good++;
        }
    }
    printf("thresh %d: %d frames, %d captured within %d samples, %d further off, %d captures "
           "away from the frame, %d missed\n",
           THRESH, N_FRAMES, good, TIMING_TOL, late, wrong, missed);
    if (wrong > 0) {
        printf("TEST FAILED: %d captures away from the frame\n", wrong);
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
