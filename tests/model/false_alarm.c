/* Low-threshold false captures of the bit-true estimator: frames at 30 dB armed with
 * thresh_i = 96, 112 and 128, where a noise crossing in the lead-in can place the fine
 * window so that its edge catches the flank of the true fine peak (rejected as an edge
 * maximum). Expects no capture whose boundary is away from the frame (more than 64
 * samples from the truth) at thresh_i = 112; the figures at 96 and 128 are printed,
 * not judged. The case name prefix is in tests/cases/model_false_alarm.txt. */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "vsm.h"
#include "vsm_internal.h"

#define THRESH 112 /* the judged threshold */
#define N_THRESH 3
static const int thresholds[N_THRESH] = {96, 112, 128};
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
    int n, t, judged_wrong = -1;
    int wrong[N_THRESH] = {0}, missed[N_THRESH] = {0}, good[N_THRESH] = {0}, late[N_THRESH] = {0},
        edges[N_THRESH] = {0}, rejects[N_THRESH] = {0};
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
    for (n = 0; n < N_THRESH * N_FRAMES; n++) {
        const int thresh = thresholds[n / N_FRAMES];
        char name[300], key[340];
        int len, k, lead_in, taps, b, truth, n_to, n_rj;
        double cfo;
        t = n / N_FRAMES;
        snprintf(name, sizeof name, "%s-%03d", prefix, n % N_FRAMES);
        snprintf(key, sizeof key, "%s/lead-in", name);
        lead_in = 300 + (int)(vsm_seed(key) % 1201);
        snprintf(key, sizeof key, "%s/taps", name);
        taps = 1 + (int)(vsm_seed(key) % 3);
        snprintf(key, sizeof key, "%s/cfo", name);
        cfo = -3.5 + 7.0 * (double)vsm_seed(key) / 4294967296.0;
        len = vsm_gen_frame(vsm_seed(name), SNR_DB, cfo, RMS_LSB, lead_in, N_PAYLOAD, taps);
        vsm_est_reset();
        vsm_est_arm(thresh);
        for (k = 0; k < len; k++) {
            int w = vsm_gen_sample(k);
            vsm_est_push(sx12(w), sx12(w >> 12));
        }
        b = vsm_est_boundary();
        truth = vsm_gen_boundary();
        vsm_est_counts(&n_to, &n_rj);
        edges[t] += vsm_est_edge_count();
        rejects[t] += n_rj;
        if (b < 0) {
            missed[t]++;
            printf("thresh %d miss  %s: no capture (truth B %d), %d fine and %d edge rejections\n",
                   thresh, name, truth, n_rj, vsm_est_edge_count());
        } else if (abs(b - truth) > AWAY) {
            wrong[t]++;
            printf("thresh %d wrong %s: B %d, truth %d (%+d), coarse maximum %d, edge flag %d\n",
                   thresh, name, b, truth, b - truth, vsm_est_peak(), (vsm_est_byte(1) >> 2) & 1);
        } else if (abs(b - truth) > TIMING_TOL) {
            late[t]++;
            printf("thresh %d timing %s: B %d, truth %d (%+d)\n", thresh, name, b, truth, b - truth);
        } else {
            good[t]++;
        }
    }
    for (t = 0; t < N_THRESH; t++) {
        printf("thresh %d%s: %d frames, %d captured within %d samples, %d further off, %d captures "
               "away from the frame, %d missed; %d fine and %d edge rejections\n",
               thresholds[t], thresholds[t] == THRESH ? " (judged)" : " (printed, not judged)",
               N_FRAMES, good[t], TIMING_TOL, late[t], wrong[t], missed[t], rejects[t], edges[t]);
        if (thresholds[t] == THRESH)
            judged_wrong = wrong[t];
    }
    if (judged_wrong != 0) {
        printf("TEST FAILED: %d captures away from the frame at thresh_i %d\n", judged_wrong, THRESH);
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
