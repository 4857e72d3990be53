#!/usr/bin/env python3

import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scenarios"))
sys.path.insert(0, HERE)
import qh_array  # noqa: E402
import qh_projector as ref  # noqa: E402


def requantize(w, shifts):
    # top-octave scaling and 12-bit rounding, bank shift clamped to 0 to 15
    out = np.zeros_like(w)
    bank = np.zeros(8, dtype=int)
    for b in range(8):
        largest = max(np.abs(w[b].real).max(), np.abs(w[b].imag).max())
        k = int(np.floor(np.log2(2047.0 / largest))) if largest > 0 else 0
        bank[b] = int(np.clip(shifts[b] + k, 0, 15))
        scaled = w[b] * 2.0 ** (bank[b] - shifts[b])
        out[b] = np.clip(np.round(scaled.real), -2048, 2047) + 1j * np.clip(np.round(scaled.imag), -2048, 2047)
    return out, bank


def beams(w, shifts, x):
    # y_b = w_b^H x with shift, round half up and saturation
    y = np.zeros((x.shape[0], 8), dtype=complex)
    xr, xi = x.real.astype(np.int64), x.imag.astype(np.int64)
    for b in range(8):
        wr, wi = w[b].real.astype(np.int64), w[b].imag.astype(np.int64)
        re = (xr * wr + xi * wi).sum(axis=1)
        im = (xi * wr - xr * wi).sum(axis=1)
        s = int(shifts[b])
        if s:
            re = (re + (1 << (s - 1))) >> s
            im = (im + (1 << (s - 1))) >> s
        y[:, b] = np.clip(re, -32768, 32767) + 1j * np.clip(im, -32768, 32767)
    return y


def emulate(folder, stem, columns, alpha, damage=0.0):
    meta, w, shifts = ref.load_scenario(folder, stem)
    samples = np.fromfile(os.path.join(folder, stem + ".samples"), dtype=np.int8).reshape(-1, 32, 2)
    first = meta["zero_spectra"] + (meta["windows"] - 1) * meta["nint"]
    real, imag = ref.exact_triangle(samples[first:first + meta["nint"]])

    # the covariance record
    beats = np.zeros(ref.RECORD_BEATS, dtype=np.uint64)
    beats[0] = np.uint64(meta["nint"] << 16)
    beats[1:1 + ref.TRI_ENTRIES] = (real.astype(np.uint64) & np.uint64(0xFFFFFFFF)) | (
        (imag.astype(np.int64).astype(np.uint64) & np.uint64(0xFFFFFFFF)) << np.uint64(32))
    beats[-1] = np.uint64(1)
    beats.tofile(os.path.join(folder, stem + ".record"))

    # projector in 18-bit-like precision, then the 12-bit bank
    q, _, _ = ref.projector(ref.hermitian(real, imag), columns, alpha)
    q = q + damage * (np.random.default_rng(0).standard_normal(q.shape))
    w_prime = ref.project(w, q)
    bank_w, bank_shift = requantize(w_prime, shifts)
    words = np.zeros(257, dtype=np.uint32)
    re = bank_w.real.astype(np.int64) & 0xFFF
    im = bank_w.imag.astype(np.int64) & 0xFFF
    words[:256] = (re | (im << 16)).ravel()
    words[256] = qh_array.shift_word(bank_shift)
    words.astype("<u4").tofile(os.path.join(folder, stem + ".readback"))

    # probe outputs through the beamformer rules
    probe = np.fromfile(os.path.join(folder, stem + ".probe"), dtype=np.int8).reshape(-1, 32, 2).astype(np.int64)
    y = beams(bank_w, bank_shift, probe[..., 0] + 1j * probe[..., 1])
    out = np.zeros((y.shape[0], 4), dtype=np.uint64)
    for m in range(4):
        for half in range(2):
            yb = y[:, 2 * m + half]
            word = (yb.real.astype(np.int64) & 0xFFFF) | ((yb.imag.astype(np.int64) & 0xFFFF) << 16)
            out[:, m] |= word.astype(np.uint64) << np.uint64(32 * half)
    out.tofile(os.path.join(folder, stem + ".probe_out"))


def run(folder, stem, extra):
    command = [sys.executable, os.path.join(HERE, "qh_projector.py"), "evaluate", "--dir", folder, "--stem", stem,
               "--record", os.path.join(folder, stem + ".record"), "--readback",
               os.path.join(folder, stem + ".readback"), "--probe-out", os.path.join(folder, stem + ".probe_out")]
    return subprocess.run(command + extra).returncode


def solver_words(values):
    # binary32 with the low six fraction bits clear, as an 18-bit mantissa widens
    bits = np.asarray(values, dtype="<f4").view("<u4") & np.uint32(0xFFFFFFC0)
    return [f"{int(b):#x}" for b in bits]


def lambdas_case(folder, stem, columns, alpha, damage):
    # statistics record values made from eigh itself, then damaged: lambda 0 moved 5 % or the rank off by one
    _, real, imag = ref.read_record(os.path.join(folder, stem + ".record"))
    r = ref.hermitian(real, imag)
    mu = np.sort(np.linalg.eigvalsh(r))[::-1][:columns]
    trace = float(np.trace(r).real)
    sigma2 = (trace - mu.sum()) / (32 - columns)
    rank = int(sum(1 for m in mu if m > alpha * sigma2))
    if damage == "lambda":
        mu[0] *= 1.05
        sigma2 = (trace - mu.sum()) / (32 - columns)
    if damage == "rank":
        rank += 1
    result = (1 << 31) | (((1 << columns) - 1) << 16) | (8 << 8) | rank
    command = [sys.executable, os.path.join(HERE, "qh_projector.py"), "lambdas", "--record",
               os.path.join(folder, stem + ".record"), "--columns", str(columns), "--alpha", str(alpha),
               "--result", hex(result), "--values", ",".join(solver_words(list(mu) + [0.0] * (4 - columns) + [sigma2]))]
    return subprocess.run(command).returncode


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else "selftest"
    generator = os.path.join(HERE, "..", "scenarios", "qh_scenarios.py")
    failures = 0
    # at 10 dB, with four interferers and with the near pair some beams miss -40 dB even in double
    # precision at 4,096 snapshots, so there only the look gain and the invariant are held
    cases = [("inr10", 4096, "full", 0.0, False, 0), ("inr40", 4096, "full", 0.0, True, 0),
             ("inr25", 1024, "small", 0.0, False, 0), ("four", 4096, "full", 0.0, False, 0),
             ("near_pair", 4096, "full", 0.0, False, 0), ("dead", 1024, "full", 0.0, False, 0),
             ("inr25", 1024, "full", 0.02, False, 1)]
    for name, nint, weights, damage, hold, expect in cases:
        stem = f"{name}_{nint}_{weights}" + ("_damaged" if damage else "")
        subprocess.run([sys.executable, generator, name, "--seed", "1", "--nint", str(nint), "--weights", weights,
                        "--out", folder, "--name", stem], check=True, stdout=subprocess.DEVNULL)
        emulate(folder, stem, 4, 4.0, damage)
        code = run(folder, stem, ["--columns", "4", "--alpha", "4"] + ([] if hold else ["--no-target"]))
        verdict = "as expected" if code == expect else "UNEXPECTED"
        print(f"{stem}: exit {code}, expected {expect}, {verdict}\n")
        failures += code != expect
    for stem in ("inr25_1024_small", "four_4096_full"):
        for damage, expect in (("", 0), ("lambda", 1), ("rank", 1)):
            code = lambdas_case(folder, stem, 4, 4.0, damage)
            verdict = "as expected" if code == expect else "UNEXPECTED"
            print(f"{stem} lambdas {damage or 'exact'}: exit {code}, expected {expect}, {verdict}\n")
            failures += code != expect
    print("qh_ref_selftest:", "PASS" if not failures else f"FAIL ({failures})")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
