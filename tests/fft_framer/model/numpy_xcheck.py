"""fft_framer reference model against NumPy (fft_framer specification, "Bit-true
arithmetic"). Runs the dump tool (argv[1]) on the seed names of
tests/cases/ff_model_numpy.txt; for every window it derotates the 12-bit input
again from the specification (table, phase, rotator), transforms it again with an
independent vectorized implementation of the block-floating-point algorithm, and
requires the model's bins, exponent and shifts to be equal; it checks the model's
double-precision DFT against numpy.fft and the model's SQNR against the one
computed here from numpy.fft, and prints the SQNR of every OFDM window. For the
generated frame of every name it also checks the block model's window geometry
(every window b = min(cp_backoff, cp_len) samples before its symbol), the too-old
rule on the window's first sample and the derotation from the boundary.
"""
import os
import subprocess
import sys

import numpy as np

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "cases",
                     "ff_model_numpy.txt")
N = 512
PH_MOD = 1 << 25
TARGET = {"ofdm-full-scale": 58.0, "ofdm-backed-off": 50.0, "ofdm-inverse": 58.0}
KINDS = ("ofdm-full-scale", "ofdm-backed-off", "ofdm-inverse", "tone", "impulse", "random")
FRAME_WINDOWS = 4  # references 0 and 1, payload 1 and 2 of every name's frame
IDX_MOD = 1 << 16
D_MAX = 2048 - 16


def frame_geometry(wkind, windex, cp, backoff):
    """o = start - B of the specification's window table, b samples early."""
    b = min(backoff, cp)
    if wkind == 0:
        return (-1024 if windex == 0 else -512) - b
    return cp + (windex - 1) * (N + cp) - b


def check_frame(tag, f):
    """Geometry and too-old rule of a block-model window; returns (d0, failures)."""
    kv = dict(zip(f[23::2], (int(v) for v in f[24::2])))
    errs = []
    o = frame_geometry(kv["wkind"], kv["windex"], kv["cp"], kv["backoff"])
    b_idx = kv["s0"] - N - kv["cp"]
    if int(f[8]) != o:
        errs.append(f"{tag}: model offset {f[8]}, specification {o}")
    if kv["start"] != (b_idx + o) % IDX_MOD:
        errs.append(f"{tag}: model start {kv['start']}, specification {(b_idx + o) % IDX_MOD}")
    # a backlog window is judged at the pulse (D = s0 - start), a later one at its last sample
    d_ready = max(kv["s0"] - (b_idx + o), N - 1)
    if kv["too_old"] != int(d_ready > D_MAX):
        errs.append(f"{tag}: too_old {kv['too_old']} at D = {d_ready} (deadline {D_MAX})")
    return o, errs


def seed_names():
    with open(CASES) as f:
        return [ln.split("#")[0].strip() for ln in f if ln.split("#")[0].strip()]


def coef(k):
    """C_k, S_k: round(2^14 cos, sin), exactly the quarter-wave table's values."""
    ang = 2.0 * np.pi * np.asarray(k, dtype=np.float64) / N
    return (np.floor(16384.0 * np.cos(ang) + 0.5).astype(np.int64),
            np.floor(16384.0 * np.sin(ang) + 0.5).astype(np.int64))


def derotate(xi, xq, cfo, d0):
    d = d0 + np.arange(N, dtype=np.int64)
    phi = np.mod(-cfo * d, PH_MOD)
    c, s = coef(((phi + (1 << 15)) >> 16) % N)
    yi = (xi * c - xq * s + (1 << 10)) >> 11
    yq = (xi * s + xq * c + (1 << 10)) >> 11
    exact = 8.0 * (xi + 1j * xq) * np.exp(2j * np.pi * phi / PH_MOD)
    err = np.abs(yi + 1j * yq - exact)
    bound_ok = bool(np.all(err <= 0.0062 * np.abs(8.0 * (xi + 1j * xq)) + 1.0))
    return yi, yq, bound_ok


def cls(vr, vi):
    lo = min(vr.min(), vi.min())
    hi = max(vr.max(), vi.max())
    if lo < -(1 << 14) or hi > (1 << 14) - 1:
        return 2
    if lo < -(1 << 13) or hi > (1 << 13) - 1:
        return 1
    return 0


def nrm(u, sh):
    return u if sh == 0 else (u + (1 << (sh - 1))) >> sh


def bfp_fft(yi, yq, inverse):
    vr, vi = (yq.copy(), yi.copy()) if inverse else (yi.copy(), yq.copy())
    shifts = []
    j = np.arange(N // 2)
    for s in range(9):
        h = 256 >> s
        sh = cls(vr, vi)
        shifts.append(sh)
        a = 2 * h * (j >> (8 - s)) + (j % h)
        b = a + h
        c, sn = coef((j % h) << s)
        ar, ai, br, bi = nrm(vr[a], sh), nrm(vi[a], sh), nrm(vr[b], sh), nrm(vi[b], sh)
        dr, di = ar - br, ai - bi
        vr[a], vi[a] = ar + br, ai + bi
        vr[b] = (dr * c + di * sn + (1 << 13)) >> 14
        vi[b] = (di * c - dr * sn + (1 << 13)) >> 14
    rev = np.array([int(format(k, "09b")[::-1], 2) for k in range(N)])
    oi, oq = vr[rev], vi[rev]
    if inverse:
        oi, oq = oq, oi
    return oi, oq, sum(shifts), shifts


def check_window(header, data):
    """Returns a list of failures of one window."""
    f = header.split()
    name, kind, inverse = f[1], f[2], int(f[4])
    cfo, d0, exp, sqnr = int(f[6]), int(f[8]), int(f[10]), float(f[12])
    shifts = [int(v) for v in f[14:23]]
    xi, xq = data[:, 1].astype(np.int64), data[:, 2].astype(np.int64)
    oi, oq = data[:, 3].astype(np.int64), data[:, 4].astype(np.int64)
    ref = data[:, 5] + 1j * data[:, 6]
    errs = []
    tag = f"{name} {kind}"
    if kind == "frame":
        tag = f"{name} frame cp_len {f[32]} backoff {f[34]} window {f[28]}/{f[30]}"
        d0, errs = check_frame(tag, f)
    if kind.startswith("ofdm") or kind == "frame":
        yi, yq, bound_ok = derotate(xi, xq, cfo, d0)
        if not bound_ok:
            errs.append(f"{tag}: rotator error beyond 0.0062 |8x| + 1")
    else:
        yi, yq = xi, xq
    ni, nq, nexp, nshifts = bfp_fft(yi, yq, inverse)
    if nexp != exp or nshifts != shifts:
        errs.append(f"{tag}: exponent {exp} shifts {shifts}, NumPy {nexp} {nshifts}")
    if not (np.array_equal(ni, oi) and np.array_equal(nq, oq)):
        bad = int(np.sum((ni != oi) | (nq != oq)))
        errs.append(f"{tag}: {bad} bins differ from the NumPy block-floating-point transform")
    y = yi + 1j * yq
    npref = np.fft.ifft(y) * N if inverse else np.fft.fft(y)
    scale = max(1.0, float(np.max(np.abs(npref))))
    if np.max(np.abs(npref - ref)) > 1e-9 * scale * N:
        errs.append(f"{tag}: double DFT differs from numpy.fft by {np.max(np.abs(npref - ref)):.3g}")
    out = (oi + 1j * oq) * 2.0 ** exp
    q = 10.0 * np.log10(np.sum(np.abs(npref) ** 2) / np.sum(np.abs(out - npref) ** 2))
    if abs(q - sqnr) > 1e-3:
        errs.append(f"{tag}: model SQNR {sqnr:.4f} dB, NumPy {q:.4f} dB")
    if kind == "tone" and int(np.argmax(np.abs(out))) != int(np.argmax(np.abs(npref))):
        errs.append(f"{tag}: tone peak at bin {int(np.argmax(np.abs(out)))}, "
                    f"NumPy {int(np.argmax(np.abs(npref)))}")
    if kind in TARGET:
        print(f"{tag}: inverse {inverse} exponent {exp} SQNR {q:.2f} dB (target {TARGET[kind]:.0f})")
        if q < TARGET[kind]:
            errs.append(f"{tag}: SQNR {q:.2f} dB below the target {TARGET[kind]:.0f} dB")
    return errs


def main():
    if len(sys.argv) != 2:
        print("usage: numpy_xcheck.py <dump tool>")
        return 2
    names = seed_names()
    if not names:
        print(f"no seed names in {CASES}")
        return 1
    run = subprocess.run([sys.argv[1]] + names, capture_output=True, text=True, timeout=300)
    if run.returncode != 0:
        print(f"dump exited {run.returncode}: {run.stderr.strip()}")
        return 1
    lines = run.stdout.splitlines()
    windows = []
    for pos, ln in enumerate(lines):
        if ln.startswith("window "):
            rows = np.array([[float(v) for v in r.split()] for r in lines[pos + 1:pos + 1 + N]])
            if rows.shape != (N, 7) or not np.array_equal(rows[:, 0], np.arange(N)):
                print(f"malformed window: {ln}")
                return 1
            windows.append((ln, rows))
    due = len(names) * (len(KINDS) + FRAME_WINDOWS)
    if len(windows) != due:
        print(f"{len(windows)} windows, expected {due}")
        return 1
    if sum(1 for h, _ in windows if h.split()[2] == "frame") != len(names) * FRAME_WINDOWS:
        print("frame windows missing")
        return 1
    fails = []
    for header, rows in windows:
        fails += check_window(header, rows)
    frames = [h.split() for h, _ in windows if h.split()[2] == "frame"]
    pairs = sorted({(int(f[32]), min(int(f[32]), int(f[34]))) for f in frames})
    print(f"{len(frames)} frame windows through the block model, "
          f"{sum(int(f[36]) for f in frames)} too old; (cp_len, b): "
          + ", ".join(f"({c}, {b})" for c, b in pairs))
    for msg in fails:
        print("FAIL:", msg)
    print(f"{len(windows)} windows: bins, exponents and shifts against NumPy, "
          f"{len(fails)} failures")
    if fails:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
