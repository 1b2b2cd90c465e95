#!/usr/bin/env python3
"""Stimulus and NumPy reference for the acquisition unit testbenches."""

import argparse
import os

import numpy as np

POINTS = 16384
HALF = POINTS // 2
FFT_SEED = 11


def write_pairs(path, values, fmt):
    with open(path, "w", encoding="ascii") as handle:
        for value in values:
            handle.write(fmt.format(value.real, value.imag))


def fft_vectors(work):
    """Frames for the FFT core test and the expected transforms from NumPy."""
    rng = np.random.default_rng(FFT_SEED)
    frames = []
    kinds = []

    # Full-scale uniform noise
    frames.append(rng.integers(-32767, 32768, POINTS) + 1j * rng.integers(-32767, 32768, POINTS))
    kinds.append(0)

    # Tone on bin 1234 with noise
    n = np.arange(POINTS)
    tone = 30000 * np.exp(2j * np.pi * 1234 * n / POINTS)
    tone += rng.normal(0, 500, POINTS) + 1j * rng.normal(0, 500, POINTS)
    frames.append(np.round(tone))
    kinds.append(0)

    # Impulse at sample 5
    impulse = np.zeros(POINTS, dtype=complex)
    impulse[5] = 32767 - 20000j
    frames.append(impulse)
    kinds.append(0)

    # Gaussian noise at sigma 6000
    noise = np.clip(np.round(rng.normal(0, 6000, POINTS)), -32767, 32767)
    noise = noise + 1j * np.clip(np.round(rng.normal(0, 6000, POINTS)), -32767, 32767)
    frames.append(noise)
    kinds.append(0)

    # Inverse transform of a random spectrum through the swap identity
    spectrum = rng.integers(-20000, 20001, POINTS) + 1j * rng.integers(-20000, 20001, POINTS)
    frames.append(spectrum)
    kinds.append(1)

    os.makedirs(work, exist_ok=True)
    with open(os.path.join(work, "fft_in.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{len(frames)}\n")
        for frame, kind in zip(frames, kinds):
            handle.write(f"{kind}\n")
            for value in frame:
                handle.write(f"{int(value.real)} {int(value.imag)}\n")
    with open(os.path.join(work, "fft_expect.txt"), "w", encoding="ascii") as handle:
        for frame, kind in zip(frames, kinds):
            expect = np.fft.fft(frame) / POINTS if kind == 0 else np.fft.ifft(frame)
            for value in expect:
                handle.write(f"{value.real:.4f} {value.imag:.4f}\n")
    print(f"acq_model: wrote {len(frames)} FFT frames to {work} (seed {FFT_SEED})")


INPUT_RATE = 40.92e6
CHIP_RATE = 1.023e6
CARRIER = 1575.42e6
CHIPS = 4092
SHORT_CHIPS = 1023
SHORT_PERIOD_SAMPLES = 4096
DATA_BIT_PERIODS = 20
RATE_UP = 512
RATE_DOWN = 5115
BLOCKS = 5
BIN_HZ = 250.0
INPUT_SAMPLES = 821000
THRESHOLDS = (0.3, 0.9, 1.5)
IF_HZ = 2.5e6
MIXER_AMPLITUDE = 31
CHIP_SAMPLES = 4


def center_fcw():
    return int(round(IF_HZ / INPUT_RATE * 2**32)) & 0xFFFFFFFF


def read_meta(work):
    meta = {}
    with open(os.path.join(work, "meta.txt"), encoding="ascii") as handle:
        for line in handle:
            key, value = line.split()
            meta[key] = float(value)
    return meta


def signal(args):
    """Write an E1-like snapshot of 3-bit samples, its code words and its truth."""
    rng = np.random.default_rng(args.seed)
    chips = SHORT_CHIPS if args.short else CHIPS
    code = rng.integers(0, 2, chips)
    if args.short:
        overlay = np.repeat(rng.integers(0, 2, 4), DATA_BIT_PERIODS)
    elif args.overlay:
        overlay = np.array([int(c) for c in args.overlay])
    else:
        overlay = rng.integers(0, 2, 25)
    doppler = args.doppler if args.doppler is not None else rng.uniform(-5000.0, 5000.0)
    period = chips / (CHIP_RATE * (1.0 + doppler / CARRIER)) * INPUT_RATE
    chip0 = args.chip0 if args.chip0 is not None else rng.uniform(0.0, period)
    phase0 = rng.uniform(0.0, 2.0 * np.pi)

    # Code, BOC(1,1) and overlay at each input sample
    n = np.arange(INPUT_SAMPLES)
    chips_elapsed = (n - chip0) / INPUT_RATE * CHIP_RATE * (1.0 + doppler / CARRIER)
    half_chips = np.floor(chips_elapsed * 2.0).astype(np.int64)
    chip = np.floor_divide(half_chips, 2)
    primary = np.mod(chip, chips)
    epoch = np.floor_divide(chip, chips)
    sign = 1.0 - 2.0 * code[primary]
    if not args.short:
        sign *= 1.0 - 2.0 * np.mod(half_chips, 2)
    sign *= 1.0 - 2.0 * overlay[np.mod(epoch, len(overlay))]

    # Carrier, amplitude for the C/N0 and unit noise per component
    amplitude = np.sqrt(10.0 ** (args.cn0 / 10.0) * 2.0 / INPUT_RATE)
    carrier = np.exp(1j * (2.0 * np.pi * (IF_HZ + doppler) * n / INPUT_RATE + phase0))
    noise = rng.normal(0.0, 1.0, INPUT_SAMPLES) + 1j * rng.normal(0.0, 1.0, INPUT_SAMPLES)
    received = amplitude * sign * carrier + noise

    # Requantize to the seven 3-bit levels
    def level(x):
        magnitude = np.abs(x)
        count = sum((magnitude >= t).astype(np.int64) for t in THRESHOLDS)
        return np.where(x < 0, -count, count)

    samples_i = level(received.real)
    samples_q = level(received.imag)

    os.makedirs(args.work, exist_ok=True)
    np.savetxt(os.path.join(args.work, "samples.txt"), np.stack([samples_i, samples_q], 1),
               fmt="%d")
    words = np.zeros(128, dtype=np.uint64)
    for index, bit in enumerate(code):
        words[index // 32] |= np.uint64(int(bit) << (index % 32))
    with open(os.path.join(args.work, "code.txt"), "w", encoding="ascii") as handle:
        for word in words:
            handle.write(f"{int(word):08x}\n")
    with open(os.path.join(args.work, "meta.txt"), "w", encoding="ascii") as handle:
        handle.write(f"doppler {doppler:.6f}\n")
        handle.write(f"chip0 {chip0:.6f}\n")
        handle.write(f"period {period:.6f}\n")
        handle.write(f"fcw {center_fcw()}\n")
        handle.write(f"samples {INPUT_SAMPLES}\n")
    print(f"acq_model: seed {args.seed} C/N0 {args.cn0} dB-Hz Doppler {doppler:.1f} Hz "
          f"chip 0 at input sample {chip0:.1f}, {INPUT_SAMPLES} samples in {args.work}")


def resample(samples, start, phase, shift):
    """Mix with the 64-phase table, integrate and dump and requantize as specified."""
    count = BLOCKS * 16384
    n = np.arange(start, samples.shape[0], dtype=np.int64)
    index = ((n * center_fcw()) % 2**32) >> 26
    angle = 2.0 * np.pi * np.arange(64) / 64
    cosine = np.floor(MIXER_AMPLITUDE * np.cos(angle) + 0.5)[index]
    sine = np.floor(MIXER_AMPLITUDE * np.sin(angle) + 0.5)[index]
    i = samples[start:, 0]
    q = samples[start:, 1]
    x = (i * cosine + q * sine) + 1j * (q * cosine - i * sine)
    # Output m ends at the input sample where the phase 512 (k + 1) + phase first reaches 5115
    k = np.arange(x.shape[0])
    dumps = np.nonzero(((phase + RATE_UP * (k + 1)) // RATE_DOWN) >
                       ((phase + RATE_UP * k) // RATE_DOWN))[0]
    cumulative = np.concatenate([[0], np.cumsum(x)])
    ends = dumps[:count] + 1
    begins = np.concatenate([[0], ends[:-1]])
    sums = cumulative[ends] - cumulative[begins]
    scale = 2.0 ** shift
    re = np.clip(np.floor(sums.real / scale + 0.5), -7, 7)
    im = np.clip(np.floor(sums.imag / scale + 0.5), -7, 7)
    return re + 1j * im


def replica(code, short=False):
    s = np.arange(POINTS)
    half = (s * 1023) // 2048
    chip = half // 2
    if short:
        return 1.0 - 2.0 * code[chip % SHORT_CHIPS]
    return (1.0 - 2.0 * code[chip]) * (1.0 - 2.0 * (half % 2))


def check(args):
    """Truth and NumPy surface statistics for the snapshot the design captured."""
    meta = read_meta(args.work)
    samples = np.loadtxt(os.path.join(args.work, "samples.txt"), dtype=np.int64)
    words = [int(line, 16) for line in open(os.path.join(args.work, "code.txt"), encoding="ascii")]
    chips = SHORT_CHIPS if args.short else CHIPS
    code = np.array([(words[c // 32] >> (c % 32)) & 1 for c in range(chips)])
    snapshot = resample(samples, args.start, args.phase, args.shift)
    spectra = np.fft.fft(snapshot.reshape(BLOCKS, POINTS), axis=1)
    reference = np.fft.fft(replica(code, args.short))
    bins = np.arange(args.first_bin, args.first_bin + args.bins)
    surfaces = np.zeros((len(bins), POINTS))
    for index, b in enumerate(bins):
        rotated = np.roll(reference, b)
        for block in range(BLOCKS):
            surfaces[index] += np.abs(np.fft.ifft(spectra[block] * np.conj(rotated))) ** 2
    flat = int(np.argmax(surfaces))
    peak_index, peak_phase = divmod(flat, POINTS)
    peak = surfaces[peak_index, peak_phase]
    best_per_bin = surfaces.max(axis=1)
    others = np.delete(best_per_bin, peak_index)
    runner_up = others.max() if len(others) else 0.0
    previous = surfaces[peak_index - 1, peak_phase] if peak_index > 0 else 0.0
    following = surfaces[peak_index + 1, peak_phase] if peak_index + 1 < len(bins) else 0.0
    distance = np.abs(((np.arange(POINTS) - peak_phase + POINTS // 2) % POINTS) - POINTS // 2)
    second = surfaces[peak_index][distance > CHIP_SAMPLES].max()
    total = surfaces[peak_index].sum()

    # Re-correlate the peak bin and its neighbours with a replica flipped at the epoch
    flipped = replica(code, args.short) * np.where(np.arange(POINTS) < (POINTS - peak_phase) % POINTS,
                                       -1.0, 1.0)
    flipped_reference = np.fft.fft(flipped)
    metric = []
    for offset in (-1, 0, 1):
        b = bins[peak_index] + offset
        total_power = 0.0
        for block in range(BLOCKS):
            plain = np.fft.ifft(spectra[block] * np.conj(np.roll(reference, b)))[peak_phase]
            flip = np.fft.ifft(spectra[block] * np.conj(np.roll(flipped_reference, b)))[peak_phase]
            total_power += max(abs(plain) ** 2, abs(flip) ** 2)
        metric.append(total_power)
    chosen = 1
    if metric[0] > metric[1] and metric[0] >= metric[2]:
        chosen = 0
    elif metric[2] > metric[1] and metric[2] > metric[0]:
        chosen = 2
    rule_bin = int(bins[peak_index]) + chosen - 1

    # Truth at the snapshot start
    period = meta["period"]
    first_epoch = meta["chip0"] + np.ceil((args.start - meta["chip0"]) / period) * period
    truth_phase = ((first_epoch - args.start) * RATE_UP + args.phase) / RATE_DOWN
    truth_phase = truth_phase % (SHORT_PERIOD_SAMPLES if args.short else POINTS)
    truth_bin = int(np.floor(meta["doppler"] / BIN_HZ + 0.5))
    with open(os.path.join(args.work, "expect.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{truth_bin} {truth_phase:.4f}\n")
        handle.write(f"{rule_bin} {peak_phase} {int(bins[peak_index])}\n")
        handle.write(f"{previous / peak:.6f} {following / peak:.6f} {second / peak:.6f} "
                     f"{total / peak:.6f} {peak / runner_up if runner_up else 1e9:.6f}\n")
    print(f"acq_model: truth bin {truth_bin} phase {truth_phase:.2f}; NumPy peak bin "
          f"{int(bins[peak_index])} phase {peak_phase}, peak over next bin {peak / runner_up:.2f}, "
          f"overlay rule bin {rule_bin}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["fft", "signal", "check"])
    parser.add_argument("--work", default="build/acq")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cn0", type=float, default=40.0)
    parser.add_argument("--doppler", type=float, default=None)
    parser.add_argument("--chip0", type=float, default=None)
    parser.add_argument("--overlay", default="")
    parser.add_argument("--short", action="store_true")
    parser.add_argument("--start", type=int, default=0)
    parser.add_argument("--phase", type=int, default=0)
    parser.add_argument("--shift", type=int, default=6)
    parser.add_argument("--first-bin", dest="first_bin", type=int, default=-40)
    parser.add_argument("--bins", type=int, default=81)
    args = parser.parse_args()
    if args.command == "fft":
        fft_vectors(args.work)
    elif args.command == "signal":
        signal(args)
    else:
        check(args)


if __name__ == "__main__":
    main()
