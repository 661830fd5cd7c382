"""volley-sync reference model: the correlation of a generated frame against NumPy.

Runs the dump tool (argv[1]) in the coarse and the fine configuration, recomputes
the lagged products x[k] conj(x[k-L]), |x[k]|^2 and their window sums directly
(int64, x[j] = 0 for j < 0, t0 = 0) and compares them with the model's sliding
sums at every sample, exactly (specification, "Reference model").
"""
import os
import subprocess
import sys

import numpy as np

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cases", "model_numpy.txt")
CONFIGS = {"coarse": (64, 64), "fine": (512, 1024)}


def seed_names():
    with open(CASES) as f:
        return [ln.split("#")[0].strip() for ln in f if ln.split("#")[0].strip()]


def direct_sums(i, q, lag, win):
    """Window sums over k = max(0, n-W+1) .. n of the lag products, int64."""
    n = len(i)
    li = np.zeros(n, dtype=np.int64)
    lq = np.zeros(n, dtype=np.int64)
    li[lag:] = i[:-lag]
    lq[lag:] = q[:-lag]
    re = i * li + q * lq
    im = q * li - i * lq
    en = i * i + q * q

    def window(v):
        c = np.cumsum(v)
        s = c.copy()
        s[win:] -= c[:-win]
        return s

    return window(re), window(im), window(en)


def check(dump, config, name):
    lag, win = CONFIGS[config]
    run = subprocess.run([dump, config, name], capture_output=True, text=True, timeout=300)
    if run.returncode != 0:
        return f"dump {config} {name} exited {run.returncode}: {run.stderr.strip()}"
    header = run.stdout.splitlines()[0].split()
    samples = int(header[header.index("samples") + 1])
    data = np.loadtxt(run.stdout.splitlines(), dtype=np.int64, comments="#", ndmin=2)
    if data.shape != (samples, 6) or samples < 4 * win:
        return f"{config}: dump has shape {data.shape}, expected ({samples}, 6)"
    if not np.array_equal(data[:, 0], np.arange(samples)):
        return f"{config}: indices out of order"
    i, q = data[:, 1], data[:, 2]
    p_re, p_im, r = direct_sums(i, q, lag, win)
    for label, model, ref in (("P re", data[:, 3], p_re), ("P im", data[:, 4], p_im), ("R", data[:, 5], r)):
        bad = np.flatnonzero(model != ref)
        if bad.size:
            k = bad[0]
            return f"{config}: {label} differs at {bad.size} samples, first {k}: model {model[k]}, NumPy {ref[k]}"
    # the frame must be in the stream: |P|/R near 1 on the coarse plateau
    # [s+127, s+255] and at the fine peak B-1 (specification, "Detection")
    boundary = int(header[header.index("boundary") + 1])
    start = boundary - 1792
    span = range(start + 127, start + 256) if config == "coarse" else range(boundary - 1, boundary)
    metric = np.hypot(p_re[span].astype(float), p_im[span].astype(float)) / np.maximum(r[span], 1)
    if metric.min() < 0.8:
        return f"{config}: the preamble's repetition is missing (|P|/R down to {metric.min():.3f})"
    print(f"{config}: {samples} samples, P and R equal NumPy at every sample; "
          f"|P|/R at the preamble {metric.min():.3f} .. {metric.max():.3f}")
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
