/* Mains switching transients through the bit-true estimator at thresh_i = 128: det_o
 * rises, fine and edge rejections, search time-outs and captures per class against
 * the transient targets of the specification (section "Verification"), and plain
 * noise of the same length. Case list: tests/cases/model_transients.txt. */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "vsm.h"
#include "vsm_internal.h"

#define THRESH 128
#define RMS_LSB 9.5 /* noise floor per component: a 300-LSB frame at 30 dB */
#define LEAD_IN 1000
#define TAU_SPLIT 32.0 /* the targets split the ringing at this decay constant */
#define MAX_CASES 8
#define MIN_COUNT 200

/* rows of the table: impulse, ringing tau <= 32, ringing tau > 32, burst, noise */
#define ROW_IMPULSE 0
#define ROW_RING_SHORT 1
#define ROW_RING_LONG 2
#define ROW_BURST 3
#define ROW_NOISE 4
#define N_ROWS 5

static const char *const row_name[N_ROWS] = {"impulse", "ringing tau <= 32", "ringing tau > 32", "burst",
                                             "plain noise"};

typedef struct {
    int transients, in_search, rises, fine_rej, edge_rej, timeouts, captures;
    long samples;
} row_t;

static row_t rows[N_ROWS];

static int sx12(int v)
{
    return (v & 0x800) ? (v & 0xFFF) - 4096 : (v & 0xFFF);
}

static int class_of(const char *kind)
{
    if (strcmp(kind, "impulse") == 0)
        return VSM_TR_IMPULSE;
    if (strcmp(kind, "ringing") == 0)
        return VSM_TR_RINGING;
    if (strcmp(kind, "burst") == 0)
        return VSM_TR_BURST;
    if (strcmp(kind, "noise") == 0)
        return VSM_TR_NONE;
    return -1;
}

/* The row of a stream position: the transient whose start is the last at or
 * before it (the lead-in counts with the first). */
static int row_at(int cls, int pos, int count, int *which)
{
    int lo = 0, hi = count - 1, start, len;
    double level, tau, freq;
    if (cls == VSM_TR_NONE) {
        *which = -1;
        return ROW_NOISE;
    }
    while (lo < hi) {
        int mid = (lo + hi + 1) / 2;
        vsm_gen_transient_info(mid, &start, &len, &level, &tau, &freq);
        if (start <= pos)
            lo = mid;
        else
            hi = mid - 1;
    }
    *which = lo;
    vsm_gen_transient_info(lo, &start, &len, &level, &tau, &freq);
    if (cls == VSM_TR_IMPULSE)
        return ROW_IMPULSE;
    if (cls == VSM_TR_BURST)
        return ROW_BURST;
    return tau <= TAU_SPLIT ? ROW_RING_SHORT : ROW_RING_LONG;
}

/* One train through the estimator, re-armed after a capture. A reaction (its
 * rise, rejection, time-out or capture) counts for the transient in whose period
 * its crossing came, though it may end in the next period. Returns the number
 * of samples, 0 if the stream could not be made. */
static int run_train(const char *name, int cls, int count)
{
    int len = vsm_gen_transients(vsm_seed(name), cls, count, RMS_LSB, LEAD_IN);
    int pos, k, start, tlen, which, react_row = ROW_NOISE, react_which = -1, last_which = -1;
    double level, tau, freq;
    if (len <= 0)
        return 0;
    if (cls != VSM_TR_NONE)
        for (k = 0; k < count; k++) {
            if (vsm_gen_transient_info(k, &start, &tlen, &level, &tau, &freq) != cls)
                return 0;
            rows[row_at(cls, start, count, &which)].transients++;
        }
    else
        rows[ROW_NOISE].transients += count;
    vsm_est_reset();
    vsm_est_arm(THRESH);
    for (pos = 0; pos < len; pos++) {
        int w = vsm_gen_sample(pos);
        int before = vsm_est_state();
        int n = vsm_est_push(sx12(w), sx12(w >> 12));
        unsigned int ev = (unsigned int)vsm_est_events(n);
        int row = row_at(cls, pos, count, &which);
        rows[row].samples++;
        /* a transient that starts while the detector still reacts to the one
         * before is not seen from SEARCH */
        if (cls != VSM_TR_NONE && which != last_which) {
            vsm_gen_transient_info(which, &start, &tlen, &level, &tau, &freq);
            if (pos == start) {
                last_which = which;
                rows[row].in_search += before == VSM_ST_SEARCH;
            }
        }
        if (before == VSM_ST_SEARCH && vsm_est_state() == VSM_ST_MAXSEARCH) {
            react_row = row;
            react_which = which;
        }
        row = react_row;
        if (ev & VSM_EV_DET_RISE) {
            rows[row].rises++;
            vsm_gen_transient_info(react_which, &start, &tlen, &level, &tau, &freq);
            if (row != ROW_NOISE && row != ROW_RING_LONG)
                printf("det_o rise %s: sample %d, %s %d at %d, len %d, level %.1f dB, tau %.1f, f %+.3f\n",
                       name, pos, row_name[row], react_which, start, tlen, level, tau, freq);
        }
        if (ev & VSM_EV_REJECT)
            rows[row].fine_rej++;
        if (ev & VSM_EV_EDGE)
            rows[row].edge_rej++;
        if (ev & VSM_EV_TIMEOUT)
            rows[row].timeouts++;
        if (vsm_est_state() == VSM_ST_FROZEN) {
            rows[row].captures++;
            printf("capture %s: sample %d, boundary %d\n", name, pos, vsm_est_boundary());
            vsm_est_arm(THRESH);
        }
    }
    return len;
}

int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : "tests/cases/model_transients.txt";
    char line[256], kind[32], name[128];
    int count, n_cases = 0, seen[4] = {0, 0, 0, 0}, r, missed = 0;
    FILE *f = fopen(path, "r");
    if (!f) {
        printf("TEST FAILED: cannot open %s\n", path);
        return 1;
    }
    while (fgets(line, sizeof line, f)) {
        char *hash = strchr(line, '#');
        int cls;
        if (hash)
            *hash = '\0';
        if (sscanf(line, "%31s %127s %d", kind, name, &count) != 3)
            continue;
        cls = class_of(kind);
        if (cls < 0 || count < MIN_COUNT || n_cases >= MAX_CASES) {
            printf("TEST FAILED: bad case '%s %s %d' in %s\n", kind, name, count, path);
            fclose(f);
            return 1;
        }
        if (!run_train(name, cls, count)) {
            printf("TEST FAILED: %s: no transient train generated\n", name);
            fclose(f);
            return 1;
        }
        seen[cls]++;
        n_cases++;
    }
    fclose(f);
    if (!seen[VSM_TR_IMPULSE] || !seen[VSM_TR_RINGING] || !seen[VSM_TR_BURST] || !seen[VSM_TR_NONE]) {
        printf("TEST FAILED: %s needs a train of every class and one of plain noise\n", path);
        return 1;
    }
    printf("thresh_i %d, noise floor %.1f LSB rms per component:\n", THRESH, RMS_LSB);
    printf("%-18s %10s %9s %9s %8s %9s %9s %9s %8s\n", "class", "transients", "in SEARCH", "samples",
           "det_o", "fine rej", "edge rej", "time-out", "capture");
    for (r = 0; r < N_ROWS; r++)
        printf("%-18s %10d %9d %9ld %8d %9d %9d %9d %8d\n", row_name[r], rows[r].transients, rows[r].in_search,
               rows[r].samples, rows[r].rises, rows[r].fine_rej, rows[r].edge_rej, rows[r].timeouts,
               rows[r].captures);
    printf("(in SEARCH: transients that began while the detector was searching, not still reacting to "
           "the one before)\n");
    for (r = 0; r < N_ROWS; r++)
        if (r != ROW_NOISE && rows[r].transients < 50) {
            printf("TEST FAILED: only %d transients of %s\n", rows[r].transients, row_name[r]);
            return 1;
        }
    /* the targets (specification, "Verification", Transient targets) */
    if (rows[ROW_IMPULSE].rises) {
        printf("TARGET MISSED: impulse: %d det_o rises (target: none)\n", rows[ROW_IMPULSE].rises);
        missed++;
    } else
        printf("target met: impulse: no det_o rise\n");
    if (rows[ROW_RING_SHORT].rises) {
        printf("TARGET MISSED: ringing, tau up to 32: %d det_o rises (target: none)\n",
               rows[ROW_RING_SHORT].rises);
        missed++;
    } else
        printf("target met: ringing, tau up to 32: no det_o rise\n");
    printf("measured: ringing, tau above 32: %d det_o rises on %d transients (no target)\n",
           rows[ROW_RING_LONG].rises, rows[ROW_RING_LONG].transients);
    if (rows[ROW_BURST].samples != rows[ROW_NOISE].samples) {
        printf("TEST FAILED: the burst and noise trains differ in length (%ld, %ld samples)\n",
               rows[ROW_BURST].samples, rows[ROW_NOISE].samples);
        return 1;
    }
    if (rows[ROW_BURST].rises > rows[ROW_NOISE].rises) {
        printf("TARGET MISSED: burst: %d det_o rises, plain noise of the same length %d\n",
               rows[ROW_BURST].rises, rows[ROW_NOISE].rises);
        missed++;
    } else
        printf("target met: burst: %d det_o rises, plain noise of the same length %d\n", rows[ROW_BURST].rises,
               rows[ROW_NOISE].rises);
    if (missed) {
        printf("TEST FAILED: %d transient targets missed\n", missed);
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
