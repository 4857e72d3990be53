#!/usr/bin/env python3

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import qh_array  # noqa: E402

PROBE_SPECTRA = 64
PROBE_AMPLITUDE = 100
AMPLITUDE_BUDGET = 120.0

# DME pulse pairs, times in us
SPECTRUM_US = 2.56
PULSE_US = 3.5
PAIR_US = 12.0
DME_DIRECTION = (-0.62, 0.35)
DME_RATE = 2700.0
DME_JITTER_US = 20.0

# interferers are (u, v, INR per element in dB)
NEAR = (0.02, 0.58)
PAIR = (0.04, 0.595)
SCENARIOS = {
    "inr10": dict(interferers=[(*NEAR, 10.0)]),
    "inr25": dict(interferers=[(*NEAR, 25.0)]),
    "inr40": dict(interferers=[(*NEAR, 40.0)]),
    "onset": dict(interferers=[(*NEAR, 30.0)], onset=0.5),
    "near_pair": dict(interferers=[(*NEAR, 30.0), (*PAIR, 24.0)]),
    "four": dict(interferers=[(*NEAR, 30.0), (*PAIR, 24.0), (-0.45, 0.62, 20.0), (0.72, 0.31, 35.0)]),
    "four_wide": dict(interferers=[(0.5, -0.06, 40.0), (-0.5, -0.06, 30.0), (0.74, -0.02, 20.0), (-0.74, -0.02, 10.0)]),
    "dead": dict(interferers=[(*NEAR, 30.0)], dead=[5, 17, 30]),
    "zero": dict(interferers=[], zero=True),
    "zero_then_inr30": dict(interferers=[(*NEAR, 30.0)], zero_windows=1),
    "noise": dict(interferers=[]),
    "dme": dict(interferers=[(*NEAR, 25.0)], dme=[40.0]),
    "four_wide_dme": dict(interferers=[(0.5, -0.06, 40.0), (-0.5, -0.06, 30.0), (0.74, -0.02, 20.0),
                                       (-0.74, -0.02, 10.0)], dme=[40.0]),
    "weak_dme": dict(interferers=[(0.5, -0.06, 40.0), (-0.5, -0.06, 20.0), (0.74, -0.02, 15.0),
                                  (-0.74, -0.02, 10.0)], dme=[30.0], steady="noise"),
    "dme_sweep": dict(interferers=[(*NEAR, 30.0)], dme=[24.0, 27.0, 30.0, 33.0, 36.0, 39.0, 42.0, 45.0, 48.0],
                      steady="noise"),
    "onset_dme": dict(interferers=[(*NEAR, 30.0)], onset=0.5, dme=[40.0]),
}


def noise_power(inrs):
    # per-element noise power, quantization included, that keeps samples inside 8 bits
    if not inrs:
        return 40.0**2
    root = sum(np.sqrt(10.0 ** (inr / 10.0)) for inr in inrs)
    sigma = AMPLITUDE_BUDGET / (root + 5.0 / np.sqrt(2.0))
    return sigma**2


def quantize(x):
    q = np.stack([np.round(x.real), np.round(x.imag)], axis=-1)
    clipped = int(np.count_nonzero((q < -128) | (q > 127)))
    return np.clip(q, -128, 127).astype(np.int8), clipped


def pulse_pairs(rng, spectra, rate, arrivals, jitter_us, levels):
    # pair start times from the first pair whose second pulse reaches spectrum 0, each pair at the next level
    # in turn
    span = spectra * SPECTRUM_US
    period = 1e6 / rate
    first = -(PAIR_US + PULSE_US)
    if arrivals == "poisson":
        times = []
        t = first + rng.exponential(period)
        while t < span:
            times.append(t)
            t += rng.exponential(period)
        times = np.array(times)
    else:
        times = np.arange(first + rng.random() * period, span + period, period)
        times = times + rng.uniform(-jitter_us, jitter_us, size=times.size)
        times = np.sort(times[(times > first) & (times < span)])
    return times, np.asarray(levels, dtype=float)[np.arange(times.size) % len(levels)]


def pulse_power(times, levels_db, spectra):
    # DME power per element over the noise power, each pulse weighted by its overlap with the spectrum
    power = np.zeros(spectra)
    for t, level in zip(times, levels_db):
        for start in (t, t + PAIR_US):
            end = start + PULSE_US
            for n in range(max(int(start // SPECTRUM_US), 0), min(int(end // SPECTRUM_US), spectra - 1) + 1):
                overlap = min(end, (n + 1) * SPECTRUM_US) - max(start, n * SPECTRUM_US)
                if overlap > 0:
                    power[n] += 10.0 ** (level / 10.0) * overlap / SPECTRUM_US
    return power


def beam_scenario(name, seed, nint, windows, extra, weight_scale, dme=None, steady=None):
    spec = SCENARIOS[name]
    rng = np.random.default_rng(seed)
    zero_spectra = spec.get("zero_windows", 0) * nint
    spectra = zero_spectra + windows * nint + extra
    inrs = [inr for _, _, inr in spec["interferers"]]
    # the DME counts in the amplitude budget at its highest level
    sigma2 = noise_power(inrs + ([max(dme["levels"])] if dme else []))
    gaussian2 = max(sigma2 - 1.0 / 6.0, 0.0)

    # noise, then each interferer with a random phase in every spectrum, or noise-like with a complex
    # gaussian envelope of the same mean power
    steady = steady or spec.get("steady", "tone")
    x = np.sqrt(gaussian2 / 2.0) * (rng.standard_normal((spectra, 32)) + 1j * rng.standard_normal((spectra, 32)))
    onset = zero_spectra + int(spec.get("onset", 0.0) * nint)
    interferers = []
    for u, v, inr in spec["interferers"]:
        amplitude = np.sqrt(10.0 ** (inr / 10.0) * sigma2)
        if steady == "noise":
            phase = (rng.standard_normal(spectra) + 1j * rng.standard_normal(spectra)) / np.sqrt(2.0)
        else:
            phase = np.exp(2j * np.pi * rng.random(spectra))
        phase[:onset] = 0.0
        x += amplitude * phase[:, None] * qh_array.steering(u, v)[None, :]
        interferers.append(dict(u=u, v=v, inr_db=inr, amplitude=amplitude))

    # DME pairs from their own stream, so that the samples of the steady sources stay as without them
    pulses = np.zeros(spectra)
    pairs = []
    if dme:
        pulse_rng = np.random.default_rng([seed, 1])
        times, levels = pulse_pairs(pulse_rng, spectra, dme["rate"], dme["arrivals"], dme["jitter_us"], dme["levels"])
        pulses = pulse_power(times, levels, spectra)
        pulses[:zero_spectra] = 0.0
        envelope = np.sqrt(pulses * sigma2 / 2.0) * (pulse_rng.standard_normal(spectra) +
                                                     1j * pulse_rng.standard_normal(spectra))
        x += envelope[:, None] * qh_array.steering(*dme["direction"])[None, :]
        pairs = [[round(float(t), 3), float(level)] for t, level in zip(times, levels)]
    x[:zero_spectra] = 0.0
    if spec.get("zero"):
        x[:] = 0.0
    dead = spec.get("dead", [])
    x[:, dead] = 0.0
    hit = pulses > 0
    _, pulse_clipped = quantize(x[hit])
    samples, clipped = quantize(x)

    probe = rng.integers(-PROBE_AMPLITUDE, PROBE_AMPLITUDE + 1, size=(PROBE_SPECTRA, 32, 2)).astype(np.int8)

    scale = qh_array.WEIGHT_MAX if weight_scale == "full" else 128
    weights = qh_array.quiescent_weights(scale)
    shift = qh_array.shift_for(scale)
    meta = dict(
        scenario=name, seed=seed, nint=nint, windows=windows, spectra=spectra, zero_spectra=zero_spectra,
        onset=onset, noise_power=sigma2, interferers=interferers, dead=dead, clipped_parts=clipped,
        weight_scale=scale, shifts=[shift] * qh_array.BEAMS, looks=qh_array.LOOKS, probe_spectra=PROBE_SPECTRA,
    )
    if steady != "tone":
        meta["steady"] = steady
    if dme:
        meta["dme"] = dict(
            u=dme["direction"][0], v=dme["direction"][1], levels_db=list(dme["levels"]), rate=dme["rate"],
            arrivals=dme["arrivals"], jitter_us=dme["jitter_us"], pulse_us=PULSE_US, pair_us=PAIR_US,
            spectrum_us=SPECTRUM_US, pulse_spectra=int(np.count_nonzero(hit)), clipped_parts=pulse_clipped,
            pairs=pairs,
        )
    return samples, probe, weights, meta, pulses.astype("<f4")


def dme_options(name, args):
    # the scenario's own pulses, with any level, rate or timing given on the command line
    levels = SCENARIOS[name].get("dme") if name in SCENARIOS else None
    if args.dme_levels:
        levels = [float(level) for level in args.dme_levels.split(",")]
    elif args.dme_inr is not None:
        levels = [args.dme_inr]
    if not levels or args.dme_rate == 0:
        return None
    direction = tuple(float(part) for part in args.dme_direction.split(",")) if args.dme_direction else DME_DIRECTION
    return dict(levels=levels, rate=args.dme_rate or DME_RATE, arrivals=args.dme_arrivals,
                jitter_us=args.dme_jitter, direction=direction)


def cov_scenario(seed, spectra, channels):
    # uniform samples with rare full-scale parts and whole-zero snapshots, for exact sums
    rng = np.random.default_rng(seed)
    samples = rng.integers(-100, 101, size=(spectra, channels, 32, 2))
    hits = rng.random((spectra, channels)) < 0.02
    where = np.nonzero(hits)
    element = rng.integers(0, 32, size=where[0].size)
    value = rng.choice(np.array([-128, 127]), size=where[0].size)
    samples[where[0], where[1], element, rng.integers(0, 2, size=where[0].size)] = value
    samples[rng.random((spectra, channels)) < 0.01] = 0
    return samples.astype(np.int8)


def main():
    parser = argparse.ArgumentParser(description="write the sample files of one scenario")
    parser.add_argument("scenario", choices=sorted(SCENARIOS) + ["cov"])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--nint", type=int, default=4096)
    parser.add_argument("--windows", type=int, default=1)
    parser.add_argument("--extra", type=int, default=128, help="spectra after the last window")
    parser.add_argument("--weights", choices=["full", "small"], default="full")
    parser.add_argument("--spectra", type=int, default=0, help="cov: spectra to draw")
    parser.add_argument("--channels", type=int, default=32, help="cov: channels to draw")
    parser.add_argument("--name", default="", help="file stem, the scenario name by default")
    parser.add_argument("--steady", choices=["tone", "noise"], help="envelope of the steady interferers")
    parser.add_argument("--dme-inr", type=float, help="DME pulse INR per element in dB")
    parser.add_argument("--dme-levels", help="DME INRs in dB, comma separated, taken by the pairs in turn")
    parser.add_argument("--dme-rate", type=float, help="DME pairs a second, 0 for none")
    parser.add_argument("--dme-arrivals", choices=["poisson", "regular"], default="poisson")
    parser.add_argument("--dme-jitter", type=float, default=DME_JITTER_US, help="regular arrivals: jitter in us")
    parser.add_argument("--dme-direction", help="u,v of the DME, direction cosines")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    stem = os.path.join(args.out, args.name or args.scenario)
    if args.scenario == "cov":
        samples = cov_scenario(args.seed, args.spectra, args.channels)
        samples.tofile(stem + ".samples")
        meta = dict(scenario="cov", seed=args.seed, spectra=args.spectra, channels=args.channels)
    else:
        samples, probe, weights, meta, pulses = beam_scenario(args.scenario, args.seed, args.nint, args.windows,
                                                              args.extra, args.weights, dme_options(args.scenario, args),
                                                              args.steady)
        samples.tofile(stem + ".samples")
        pulses.tofile(stem + ".pulses")
        probe.tofile(stem + ".probe")
        with open(stem + ".weights", "wb") as out:
            out.write(qh_array.weight_set_bytes(weights, meta["shifts"]))
    with open(stem + ".json", "w") as out:
        json.dump(meta, out, indent=1)
    print(f"{stem}: {meta['spectra']} spectra")


if __name__ == "__main__":
    main()
