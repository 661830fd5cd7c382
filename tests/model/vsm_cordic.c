/* volley-sync reference model: the serial CORDIC and thK, bit-true to the
 * specification, section "Bit-true arithmetic" (CORDIC, Threshold and compare). */
#include "vsm.h"
#include "vsm_internal.h"

static const int64_t vsm_atan_table[VSM_ITERS] = {
    131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
    652, 326, 163, 81, 41, 20, 10, 5};

/* The 32-bit CORDIC input of a value: its low 32 bits, signed. */
static int64_t cordic_in(long long v)
{
    return vsm_sext((int64_t)v, VSM_CIN_W);
}

/* x and y are CORD_W = 38-bit registers; the specification states that no
 * input overflows them, so the model keeps them exact and wraps only as
 * the register would (a no-op unless that statement were false). */
static int64_t cord_reg(int64_t v)
{
    return vsm_sext(v, VSM_CORD_W);
}

void vsm_cordic_vec(long long x_in, long long y_in, long long *mag, long long *yres, int *ang)
{
    int64_t x = vsm_shl(cordic_in(x_in), VSM_CGUARD);
    int64_t y = vsm_shl(cordic_in(y_in), VSM_CGUARD);
    int64_t z;
    int i;
    if (x < 0) {
        x = -x;
        y = -y;
        z = (int64_t)1 << (VSM_ZW - 1);
    } else {
        z = 0;
    }
    for (i = 0; i < VSM_ITERS; i++) {
        int64_t xs = vsm_asr(x, i);
        int64_t ys = vsm_asr(y, i);
        if (y >= 0) {
            x = cord_reg(x + ys);
            y = cord_reg(y - xs);
            z = vsm_wrapu(z + vsm_atan_table[i], VSM_ZW);
        } else {
            x = cord_reg(x - ys);
            y = cord_reg(y + xs);
            z = vsm_wrapu(z - vsm_atan_table[i], VSM_ZW);
        }
    }
    if (mag)
        *mag = (long long)vsm_asr(x, VSM_CGUARD);
    if (yres)
        *yres = (long long)vsm_asr(y, VSM_CGUARD);
    if (ang)
        *ang = (int)(vsm_wrapu(z + 8, VSM_ZW) >> 4);
}

void vsm_cordic_rot(long long x_in, long long y_in, int a, long long *xo, long long *yo, int *zres)
{
    int64_t x = vsm_shl(cordic_in(x_in), VSM_CGUARD);
    int64_t y = vsm_shl(cordic_in(y_in), VSM_CGUARD);
    int64_t z = vsm_wrapu(vsm_shl((int64_t)(a & 0xFFFF), VSM_CGUARD), VSM_ZW);
    const int64_t quarter = (int64_t)1 << (VSM_ZW - 2);
    int i;
    if (z >= quarter && z < 3 * quarter) {
        x = -x;
        y = -y;
        z = vsm_wrapu(z + ((int64_t)1 << (VSM_ZW - 1)), VSM_ZW);
    }
    for (i = 0; i < VSM_ITERS; i++) {
        int64_t xs = vsm_asr(x, i);
        int64_t ys = vsm_asr(y, i);
        if (vsm_sext(z, VSM_ZW) >= 0) {
            x = cord_reg(x - ys);
            y = cord_reg(y + xs);
            z = vsm_wrapu(z - vsm_atan_table[i], VSM_ZW);
        } else {
            x = cord_reg(x + ys);
            y = cord_reg(y - xs);
            z = vsm_wrapu(z + vsm_atan_table[i], VSM_ZW);
        }
    }
    if (xo)
        *xo = (long long)vsm_asr(x, VSM_CGUARD);
    if (yo)
        *yo = (long long)vsm_asr(y, VSM_CGUARD);
    if (zres)
        *zres = (int)(vsm_wrapu(z + 8, VSM_ZW) >> 4);
}

int vsm_thk(int thresh)
{
    return (int)(((int64_t)(thresh & 0xFF) * VSM_K_Q) >> 8);
}
