"""volley-sync reference model: the correlation of a generated frame against NumPy.

Runs the dump tool (argv[1]) in the coarse and the fine configuration, recomputes
the lagged products x[k] conj(x[k-L]), |x[k]|^2 and their window sums directly
(int64, x[j] = 0 for j < 0, t0 = 0: P over the W newest products, R over the WR
newest energies, WR = L + W = 128 coarse and W fine) and compares them with the
model's sliding sums at every sample, exactly (specification, "Bit-true
arithmetic" and "Reference model").
"""
import os
import subprocess
import sys

import numpy as np

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cases", "model_numpy.txt")
# lag L, window W of P, window WR of R
CONFIGS = {"coarse": (64, 64, 128), "fine": (512, 1024, 1024)}


def seed_names():
    with open(CASES) as f:
        return [ln.split("#")[0].strip() for ln in f if ln.split("#")[0].strip()]


def direct_sums(i, q, lag, win, win_r):
    """P over k = max(0, n-W+1) .. n, R over k = max(0, n-WR+1) .. n, int64."""
    n = len(i)
    li = np.zeros(n, dtype=np.int64)
    lq = np.zeros(n, dtype=np.int64)
    li[lag:] = i[:-lag]
    lq[lag:] = q[:-lag]
    re = i * li + q * lq
    im = q * li - i * lq
    en = i * i + q * q

    def window(v, w):
        c = np.cumsum(v)
        s = c.copy()
        s[w:] -= c[:-w]
        return s

    return window(re, win), window(im, win), window(en, win_r)


def check(dump, config, name):
    lag, win, win_r = CONFIGS[config]
    run = subprocess.run([dump, config, name], capture_output=True, text=True, timeout=300)
    if run.returncode != 0:
        return f"dump {config} {name} exited {run.returncode}: {run.stderr.strip()}"
    header = run.stdout.splitlines()[0].split()
    samples = int(header[header.index("samples") + 1])
    if (int(header[header.index("lag") + 1]), int(header[header.index("win") + 1]),
            int(header[header.index("wr") + 1])) != (lag, win, win_r):
        return f"{config}: the dump's lag and windows differ from {lag}, {win}, {win_r}"
    data = np.loadtxt(run.stdout.splitlines(), dtype=np.int64, comments="#", ndmin=2)
    if data.shape != (samples, 6) or samples < 4 * max(win, win_r):
        return f"{config}: dump has shape {data.shape}, expected ({samples}, 6)"
    if not np.array_equal(data[:, 0], np.arange(samples)):
        return f"{config}: indices out of order"
    i, q = data[:, 1], data[:, 2]
    p_re, p_im, r = direct_sums(i, q, lag, win, win_r)
    for label, model, ref in (("P re", data[:, 3], p_re), ("P im", data[:, 4], p_im), ("R", data[:, 5], r)):
        bad = np.flatnonzero(model != ref)
        if bad.size:
            k = bad[0]
            return f"{config}: {label} differs at {bad.size} samples, first {k}: model {model[k]}, NumPy {ref[k]}"
    # the frame must be in the stream: the ideal metric (2|P|/R coarse, where R
    # spans both halves of P, |P|/R fine) near 1 on the coarse plateau
    # [s+127, s+255] and at the fine peak B-1 (specification, "Detection")
    boundary = int(header[header.index("boundary") + 1])
    start = boundary - 1792
    span = range(start + 127, start + 256) if config == "coarse" else range(boundary - 1, boundary)
    scale = 2.0 if config == "coarse" else 1.0
    metric = scale * np.hypot(p_re[span].astype(float), p_im[span].astype(float)) / np.maximum(r[span], 1)
    if metric.min() < 0.8 or metric.max() > 1.2:
        return f"{config}: the preamble's repetition is missing (metric {metric.min():.3f} .. {metric.max():.3f})"
    print(f"{config}: {samples} samples, P (W {win}) and R (WR {win_r}) equal NumPy at every sample; "
          f"metric at the preamble {metric.min():.3f} .. {metric.max():.3f}")
    return None


def main():
    if len(sys.argv) < 2:
        print("TEST FAILED: usage: numpy_xcheck.py DUMP_TOOL")
        return 1
    try:
        names = seed_names()
    except OSError as err:
        print(f"TEST FAILED: cannot read the case list: {err}")
        return 1
    if not names:
        print("TEST FAILED: no seed names")
        return 1
    errors = []
    for name in names:
        for config in CONFIGS:
            try:
                err = check(sys.argv[1], config, name)
            except (OSError, ValueError, subprocess.SubprocessError) as exc:
                err = f"{config} {name}: {exc}"
            if err:
                errors.append(err)
    if errors:
        for err in errors:
            print(err)
        print(f"TEST FAILED: {errors[0]}")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
