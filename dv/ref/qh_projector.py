#!/usr/bin/env python3

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scenarios"))
import qh_array  # noqa: E402

RECORD_BEATS = 530
TRI_ENTRIES = 528
SUPPRESSION_TARGET_DB = -40.0
LOOK_GAIN_TOLERANCE_DB = 0.5
INVARIANT_LIMIT = 2.0**-10
EIGH_MARGIN_DB = 3.0
# solver values from a statistics record against eigh: eigenvalues inside the reference rank to this
# fraction, every kept lambda inside the spectrum to this fraction of the largest eigenvalue, sigma^2 to
# this fraction of trace / (32 - d), and the rank compared only when no eigenvalue is within a factor of
# two of the threshold
INTERFERENCE_BOUND = 2.0**-7
SPECTRUM_BOUND = 2.0**-12
SIGMA_BOUND = 2.0**-13
RANK_MARGIN = 2.0


def tri_pairs():
    return [(i, j) for i in range(32) for j in range(i, 32)]


def exact_triangle(samples):
    # R_ij = sum of x_i conj(x_j) over snapshots [n][32][2], int64 parts
    s = samples.astype(np.int64)
    re, im = s[..., 0], s[..., 1]
    i, j = np.triu_indices(32)
    real = (re[:, i] * re[:, j] + im[:, i] * im[:, j]).sum(axis=0)
    imag = (im[:, i] * re[:, j] - re[:, i] * im[:, j]).sum(axis=0)
    return real, imag


def hermitian(real, imag):
    r = np.zeros((32, 32), dtype=complex)
    i, j = np.triu_indices(32)
    r[i, j] = real + 1j * imag
    r[j, i] = real - 1j * imag
    return r


def read_record(path):
    beats = np.fromfile(path, dtype="<u8")
    assert beats.size == RECORD_BEATS, f"{path}: {beats.size} beats"
    header = int(beats[0])
    entries = beats[1:1 + TRI_ENTRIES]
    real = (entries & 0xFFFFFFFF).astype(np.uint32).view(np.int32).astype(np.int64)
    imag = (entries >> np.uint64(32)).astype(np.uint32).view(np.int32).astype(np.int64)
    fields = dict(slot=header & 0x1F, generation=(header >> 8) & 0xFF, snapshots=(header >> 16) & 0x7FFF,
                  clipped=(header >> 32) & 0x7FFF, sequence=header >> 48)
    return fields, real, imag


def projector(r, columns, alpha):
    # top eigenvectors kept by the rank rule, Q is [32][rank]
    values, vectors = np.linalg.eigh(r)
    order = np.argsort(values)[::-1]
    values, vectors = values[order], vectors[:, order]
    top = values[:columns]
    noise = max((np.trace(r).real - top.sum()) / (32 - columns), 0.0)
    keep = [k for k in range(columns) if top[k] > 0 and top[k] > alpha * noise]
    return vectors[:, keep], values, noise


def project(w, q):
    return w - (q @ (q.conj().T @ w.T)).T


def requantize(w_prime, shifts):
    # the projector's 12-bit rule on weights in quiescent steps, as effective weights and bank shifts
    out = np.zeros_like(w_prime)
    banks = np.zeros(w_prime.shape[0], dtype=int)
    for b in range(w_prime.shape[0]):
        largest = max(np.abs(w_prime[b].real).max(), np.abs(w_prime[b].imag).max())
        bits = int(np.floor(largest * 256.0)).bit_length()
        power = 19 - bits if bits else 0
        bank = int(np.clip(shifts[b] + power, 0, 15))
        scaled = w_prime[b] * 2.0 ** (bank - shifts[b])
        parts = [np.clip(np.floor(part + 0.5), -2048, 2047) for part in (scaled.real, scaled.imag)]
        out[b] = (parts[0] + 1j * parts[1]) / 2.0**bank
        banks[b] = bank
    return out, banks


def live(meta):
    mask = np.ones(32)
    mask[meta.get("dead", [])] = 0.0
    return mask


def load_scenario(folder, stem):
    with open(os.path.join(folder, stem + ".json")) as source:
        meta = json.load(source)
    raw = np.fromfile(os.path.join(folder, stem + ".weights"), dtype="<u4")
    w = qh_array.parse_weight_words(raw[:256])
    shifts = np.array(qh_array.unpack_shifts(raw[256]))
    return meta, w, shifts


def probe_weights(folder, stem, output_path):
    # effective weights of each beam, fitted to the delivered probe outputs
    x = np.fromfile(os.path.join(folder, stem + ".probe"), dtype=np.int8).reshape(-1, 32, 2).astype(float)
    x = x[..., 0] + 1j * x[..., 1]
    beats = np.fromfile(output_path, dtype="<u8").reshape(-1, 4)
    count = min(len(beats), len(x))
    x, beats = x[:count], beats[:count]
    y = np.zeros((count, 8), dtype=complex)
    for m in range(4):
        for half in range(2):
            word = (beats[:, m] >> np.uint64(32 * half)) & np.uint64(0xFFFFFFFF)
            re = (word & np.uint64(0xFFFF)).astype(np.uint16).view(np.int16).astype(float)
            im = (word >> np.uint64(16)).astype(np.uint16).view(np.int16).astype(float)
            y[:, 2 * m + half] = re + 1j * im
    saturated = int(np.count_nonzero((np.abs(y.real) >= 32767) | (np.abs(y.imag) >= 32767)))
    g, *_ = np.linalg.lstsq(x, y, rcond=None)
    residual = np.abs(x @ g - y).max()
    return g.conj().T, residual, saturated, count


def db(ratio):
    return 10.0 * np.log10(max(ratio, 1e-30))


def weight_file(path):
    raw = np.fromfile(path, dtype="<u4")
    return qh_array.parse_weight_words(raw[:256]), np.array(qh_array.unpack_shifts(raw[256]))


def evaluate(args):
    meta, w, shifts = load_scenario(args.dir, args.stem)
    header, real, imag = read_record(args.record)
    r = hermitian(real, imag)
    q, values, noise = projector(r, args.columns, args.alpha)
    rank = q.shape[1]
    w_eff = w / (2.0 ** shifts)[:, None]
    reference = project(w_eff, q)
    looks = [live(meta) * qh_array.steering(u, v) for u, v in meta["looks"]]
    sources = [live(meta) * qh_array.steering(s["u"], s["v"]) for s in meta["interferers"]]
    ok = True
    invariant = None

    name = args.name or args.stem
    report = not args.no_target and not args.summed_target
    print(f"{args.stem}: window of {header['snapshots']} snapshots, clipped {header['clipped']}, "
          f"eigenvalues {np.array2string(values[:6] / max(noise, 1e-30), precision=1)} x noise {noise:.3g}, "
          f"reference rank {rank}")

    # the design's rank must be the one eigh gives under the same rule
    if args.rank is not None:
        threshold = args.alpha * noise
        print(f"  solver rank {args.rank}, reference {rank}: top {args.columns} eigenvalues "
              f"{np.array2string(values[:args.columns], precision=4)}, sigma^2 {noise:.4g}, "
              f"alpha sigma^2 {threshold:.4g}")
        if args.rank != rank:
            print(f"  FAIL solver rank {args.rank} differs from the reference rank {rank}")
            ok = False
        if report:
            print(f"MEASURED {name}.rank {args.rank} target {rank} {'met' if args.rank == rank else 'MISSED'} "
                  f"(eigh rank, alpha {args.alpha:g}, d {args.columns})")

    measured = None
    fitted = None
    if args.probe_out:
        measured, residual, saturated, count = probe_weights(args.dir, args.stem, args.probe_out)
        print(f"  fitted {count} probe spectra: largest residual {residual:.2f} LSB, {saturated} saturated parts")
        if residual > 2.0 or saturated:
            print("  FAIL probe outputs are not one linear map (mixed banks or saturation)")
            ok = False
        fitted = measured

    if args.readback:
        projected, bank_shifts = weight_file(args.readback)
        readback = projected / (2.0 ** bank_shifts)[:, None]
        worst = 0.0
        for b in range(8):
            ratio = np.linalg.norm(q.conj().T @ readback[b]) / np.linalg.norm(w_eff[b])
            worst = max(worst, ratio)
        verdict = "pass" if worst < INVARIANT_LIMIT else "FAIL"
        print(f"  ||Q^H w'|| / ||w|| worst beam {worst:.3e} (2^{np.log2(max(worst, 1e-30)):.1f}), "
              f"limit 2^-10: {verdict}")
        print(f"  bank shifts {bank_shifts.tolist()}, quiescent shifts {shifts.tolist()}")
        ok &= worst < INVARIANT_LIMIT
        invariant = worst
        if measured is not None:
            mismatch = np.abs(measured - readback).max() / np.abs(readback).max()
            print(f"  readback against fitted weights: largest relative difference {mismatch:.2e}")
            if mismatch > 1e-3:
                print("  FAIL delivered beams do not use the read-back projected weights")
                ok = False
        # the fit error is close to the residual at these depths, so the committed bank itself is measured
        measured = readback

    if measured is None:
        print("  no solver result to check")
        return 1

    before = np.array([[abs(np.vdot(w_eff[b], a)) ** 2 for a in sources] for b in range(8)])
    after = np.array([[abs(np.vdot(measured[b], a)) ** 2 for a in sources] for b in range(8)])
    after_ref = np.array([[abs(np.vdot(reference[b], a)) ** 2 for a in sources] for b in range(8)])
    suppression = np.vectorize(db)(after / before) if sources else np.zeros((8, 0))
    suppression_ref = np.vectorize(db)(after_ref / before) if sources else np.zeros((8, 0))

    # the reference at 12 bits shows how much of a gap the weight format alone leaves
    quantized, quantized_banks = requantize(project(w, q), shifts)
    after_quantized = np.array([[abs(np.vdot(quantized[b], a)) ** 2 for a in sources] for b in range(8)])
    suppression_quantized = np.vectorize(db)(after_quantized / before) if sources else np.zeros((8, 0))

    # one rounding draw can cancel by chance, so the mean rounding power of each cell is printed beside it
    floor = np.array([[np.sum(np.abs(a) ** 2) / 6.0 * 2.0 ** (-2 * int(quantized_banks[b])) for a in sources]
                      for b in range(8)])
    rounding_floor = np.vectorize(db)(floor / before) if sources else np.zeros((8, 0))

    print("  beam  look gain dB   ref    diff | interferer power after/before dB, solver (ref)")
    gain_diff = np.zeros(8)
    for b in range(8):
        quiet = abs(np.vdot(w_eff[b], looks[b]))
        gain = 20 * np.log10(abs(np.vdot(measured[b], looks[b])) / quiet)
        gain_ref = 20 * np.log10(abs(np.vdot(reference[b], looks[b])) / quiet)
        cells = [f"{suppression[b, k]:7.1f} ({suppression_ref[b, k]:6.1f})" for k in range(len(sources))]
        gain_diff[b] = gain - gain_ref
        flag = "" if abs(gain_diff[b]) <= LOOK_GAIN_TOLERANCE_DB else "  FAIL"
        print(f"  {b:4d} {gain:9.2f} {gain_ref:8.2f} {gain_diff[b]:7.2f} | {' '.join(cells)}{flag}")
    ok &= bool(np.all(np.abs(gain_diff) <= LOOK_GAIN_TOLERANCE_DB))

    held = [k for k in range(len(sources)) if args.nulled_sources < 0 or k < args.nulled_sources]
    if args.summed_target:
        # whole beam output, all eight beams together
        for k in held:
            total = db(after[:, k].sum() / before[:, k].sum())
            total_ref = db(after_ref[:, k].sum() / before[:, k].sum())
            met = total <= SUPPRESSION_TARGET_DB
            verdict = ("pass" if met else "FAIL") if not args.no_target else ("met" if met else "not met, not held")
            s = meta["interferers"][k]
            print(f"  interferer {k} at ({s['u']}, {s['v']}), {s['inr_db']} dB INR, summed over the beams: "
                  f"{total:.1f} dB (reference {total_ref:.1f} dB), target {SUPPRESSION_TARGET_DB:.0f} dB: {verdict}")
            ok &= met or args.no_target
    elif held:
        # every beam and every interferer on its own
        for k in held:
            s = meta["interferers"][k]
            for b in range(8):
                if suppression[b, k] <= SUPPRESSION_TARGET_DB:
                    continue
                note = ""
                if suppression[b, k] - suppression_ref[b, k] > EIGH_MARGIN_DB:
                    note = f", {suppression[b, k] - suppression_ref[b, k]:.1f} dB worse than the reference"
                verdict = "FAIL" if not args.no_target else "not held"
                fit = ""
                if fitted is not None and fitted is not measured:
                    fit = f", probe fit {db(abs(np.vdot(fitted[b], sources[k])) ** 2 / before[b, k]):.1f} dB"
                print(f"  {verdict} beam {b} interferer {k} ({s['inr_db']} dB INR): {suppression[b, k]:.1f} dB, "
                      f"reference {suppression_ref[b, k]:.1f} dB{note} (reference at 12 bits "
                      f"{suppression_quantized[b, k]:.1f} dB, rounding floor {rounding_floor[b, k]:.1f} dB at "
                      f"bank shift {quantized_banks[b]}{fit})")
        worst = max(((b, k) for k in held for b in range(8)), key=lambda cell: suppression[cell])
        met = suppression[worst] <= SUPPRESSION_TARGET_DB
        ok &= met or args.no_target
        if report:
            b, k = worst
            print(f"MEASURED {name}.suppression_db {suppression[worst]:.1f} target {SUPPRESSION_TARGET_DB:.0f} "
                  f"{'met' if met else 'MISSED'} (worst beam {b}, interferer {k} at "
                  f"{meta['interferers'][k]['inr_db']:g} dB INR, eigh {suppression_ref[worst]:.1f} dB, "
                  f"eigh at 12 bits {suppression_quantized[worst]:.1f} dB, rounding floor "
                  f"{rounding_floor[worst]:.1f} dB)")

    if report:
        b = int(np.argmax(np.abs(gain_diff)))
        met = abs(gain_diff[b]) <= LOOK_GAIN_TOLERANCE_DB
        print(f"MEASURED {name}.look_gain_vs_eigh_db {gain_diff[b]:.2f} target {LOOK_GAIN_TOLERANCE_DB:g} "
              f"{'met' if met else 'MISSED'} (worst beam {b})")
        if invariant is not None:
            met = invariant < INVARIANT_LIMIT
            print(f"MEASURED {name}.qhw_over_w_log2 {np.log2(max(invariant, 1e-30)):.1f} target -10 "
                  f"{'met' if met else 'MISSED'}")
    if args.expect_rank is not None and rank != args.expect_rank:
        print(f"  FAIL reference rank {rank}, scenario expects {args.expect_rank}")
        ok = False
    print(f"  {args.stem}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


def reference_only(args):
    # reference projector on a scenario window, without a simulation
    meta, w, shifts = load_scenario(args.dir, args.stem)
    samples = np.fromfile(os.path.join(args.dir, args.stem + ".samples"), dtype=np.int8).reshape(-1, 32, 2)
    first = meta["zero_spectra"] + args.window * meta["nint"]
    real, imag = exact_triangle(samples[first:first + meta["nint"]])
    r = hermitian(real, imag)
    q, values, noise = projector(r, args.columns, args.alpha)
    w_eff = w / (2.0 ** shifts)[:, None]
    reference = project(w_eff, q)
    print(f"{args.stem} window {args.window}: rank {q.shape[1]}, "
          f"eigenvalues/noise {np.array2string(values[:6] / max(noise, 1e-30), precision=1)}")
    for k, s in enumerate(meta["interferers"]):
        a = live(meta) * qh_array.steering(s["u"], s["v"])
        before = sum(abs(np.vdot(w_eff[b], a)) ** 2 for b in range(8))
        after = sum(abs(np.vdot(reference[b], a)) ** 2 for b in range(8))
        worst = max(db(abs(np.vdot(reference[b], a)) ** 2 / abs(np.vdot(w_eff[b], a)) ** 2) for b in range(8))
        print(f"  interferer {k} {s['inr_db']} dB: all beams {db(after / before):.1f} dB, worst beam {worst:.1f} dB")
    gains = [20 * np.log10(abs(np.vdot(reference[b], a)) / abs(np.vdot(w_eff[b], a)))
             for b, a in enumerate(live(meta) * qh_array.steering(u, v) for u, v in meta["looks"])]
    print(f"  look gains dB {np.round(gains, 2).tolist()}")
    return 0


def check_lambdas(args):
    _, real, imag = read_record(args.record)
    r = hermitian(real, imag)
    mu = np.sort(np.linalg.eigvalsh(r))[::-1]
    trace = float(np.trace(r).real)
    d = args.columns
    result = int(args.result, 0)
    rank, kept = result & 7, (result >> 16) & 0xF
    bits = np.array([int(v, 0) for v in args.values.split(",")], dtype="<u4")
    values = bits.view("<f4").astype(float)
    lam, sigma2 = values[:4], values[4]
    kept_columns = [k for k in range(4) if kept >> k & 1]

    noise = max((trace - mu[:d].sum()) / (32 - d), 0.0)
    threshold = args.alpha * noise
    reference_rank = sum(1 for k in range(d) if mu[k] > 0 and mu[k] > threshold)
    clear = all(not (threshold / RANK_MARGIN <= mu[k] <= threshold * RANK_MARGIN) for k in range(d))
    print(f"eigh: top {np.array2string(mu[:d], precision=6)}, smallest {mu[-1]:.6g}, trace {trace:.6g}, "
          f"noise {noise:.6g}, reference rank {reference_rank}{'' if clear else ' (near the threshold)'}")
    print(f"record: rank {rank}, kept {kept:#x}, lambdas {np.array2string(lam, precision=6)}, sigma^2 {sigma2:.6g}")
    ok = True

    if clear and rank != reference_rank:
        print(f"  FAIL rank {rank}, eigh gives {reference_rank}")
        ok = False
    top = sorted((lam[k] for k in kept_columns), reverse=True)
    if clear and len(top) < reference_rank:
        print(f"  FAIL {len(top)} kept columns for a reference rank of {reference_rank}")
        ok = False
    # columns of a window of noise alone seldom settle on eigenvectors, so only the bounds below apply there
    compared = 0 if args.noise else min(reference_rank, len(top))
    for i in range(compared):
        error = abs(top[i] - mu[i]) / mu[i]
        print(f"  lambda {i}: {top[i]:.6g} against {mu[i]:.6g}, relative error {error:.2e} "
              f"(bound {INTERFERENCE_BOUND:.2e})")
        if error > INTERFERENCE_BOUND:
            print("  FAIL interference eigenvalue outside the bound")
            ok = False
    low, high = mu[-1] - SPECTRUM_BOUND * mu[0], mu[0] * (1 + INTERFERENCE_BOUND)
    for k in kept_columns:
        if not low <= lam[k] <= high:
            print(f"  FAIL lambda {k} = {lam[k]:.6g} outside the spectrum [{low:.6g}, {high:.6g}]")
            ok = False

    tolerance = SIGMA_BOUND * trace / (32 - d)
    own = max((trace - sum(lam[k] for k in kept_columns)) / (32 - d), 0.0)
    floor = (trace - mu[:len(kept_columns)].sum()) / (32 - d) - tolerance
    print(f"  sigma^2 {sigma2:.6g}, from the record's own lambdas {own:.6g}, eigh floor {floor:.6g}, "
          f"tolerance {tolerance:.3g}")
    if abs(sigma2 - own) > tolerance:
        print("  FAIL sigma^2 does not follow from the trace and the kept lambdas")
        ok = False
    if sigma2 < floor:
        print("  FAIL sigma^2 below what any orthonormal kept columns allow")
        ok = False
    print(f"  lambdas: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


def write_triangle(args):
    samples = np.fromfile(args.samples, dtype=np.int8).reshape(-1, args.channels, 32, 2)
    picked = samples[args.first:args.first + args.count, args.channel]
    real, imag = exact_triangle(picked)
    np.stack([real, imag], axis=1).astype("<i8").tofile(args.out)
    return 0


def main():
    parser = argparse.ArgumentParser(description="double-precision projector and solver checks")
    sub = parser.add_subparsers(dest="command", required=True)

    check = sub.add_parser("evaluate", help="check a solver result against the reference projector")
    check.add_argument("--dir", required=True)
    check.add_argument("--stem", required=True)
    check.add_argument("--record", required=True, help="covariance the window captured, in export record format")
    check.add_argument("--readback", help="projected weights and bank shift word as read back, 257 words")
    check.add_argument("--probe-out", help="output beats of the nulled channel for the probe spectra")
    check.add_argument("--columns", type=int, default=4)
    check.add_argument("--alpha", type=float, default=4.0)
    check.add_argument("--rank", type=int, help="rank the solver reported")
    check.add_argument("--expect-rank", type=int)
    check.add_argument("--nulled-sources", type=int, default=-1, help="interferers the target applies to")
    check.add_argument("--no-target", action="store_true", help="print the suppression without holding the target")
    check.add_argument("--summed-target", action="store_true",
                       help="hold the target on the output summed over the eight beams, not beam by beam")
    check.add_argument("--name", help="prefix of the MEASURED lines, the stem by default")
    check.set_defaults(run=evaluate)

    ref = sub.add_parser("reference", help="reference projector on a scenario window")
    ref.add_argument("--dir", required=True)
    ref.add_argument("--stem", required=True)
    ref.add_argument("--window", type=int, default=0)
    ref.add_argument("--columns", type=int, default=4)
    ref.add_argument("--alpha", type=float, default=4.0)
    ref.set_defaults(run=reference_only)

    eig = sub.add_parser("lambdas", help="solver values of a statistics record against numpy eigh")
    eig.add_argument("--record", required=True, help="covariance the window captured, in export record format")
    eig.add_argument("--columns", type=int, default=4)
    eig.add_argument("--alpha", type=float, default=4.0)
    eig.add_argument("--result", required=True, help="SLOT_RESULT word")
    eig.add_argument("--values", required=True, help="lambda 0 to 3 and sigma^2 as binary32 words, comma separated")
    eig.add_argument("--noise", action="store_true",
                     help="a window of noise alone: no eigenvalue bound inside the reference rank")
    eig.set_defaults(run=check_lambdas)

    tri = sub.add_parser("triangle", help="exact integer window sums of one channel")
    tri.add_argument("--samples", required=True)
    tri.add_argument("--channels", type=int, required=True)
    tri.add_argument("--channel", type=int, required=True)
    tri.add_argument("--first", type=int, required=True)
    tri.add_argument("--count", type=int, required=True)
    tri.add_argument("--out", required=True)
    tri.set_defaults(run=write_triangle)

    args = parser.parse_args()
    sys.exit(args.run(args))


if __name__ == "__main__":
    main()
