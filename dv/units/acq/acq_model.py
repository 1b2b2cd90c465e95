#!/usr/bin/env python3
"""Stimulus and NumPy reference for the acquisition unit testbenches."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from acq_surface import SurfaceBound  # noqa: E402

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

    # Inverse via the swap identity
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

    # NumPy, then the bit-exact model
    with open(os.path.join(work, "fft_expect.txt"), "w", encoding="ascii") as handle:
        for frame, kind in zip(frames, kinds):
            if kind == 0:
                expect = np.fft.fft(frame) / POINTS
                exact = core_fft(frame)
            else:
                expect = np.fft.ifft(frame)
                swapped = core_fft(frame.imag + 1j * frame.real)
                exact = swapped.imag + 1j * swapped.real
            for value, bits in zip(expect, exact):
                handle.write(f"{value.real:.4f} {value.imag:.4f} "
                             f"{int(bits.real)} {int(bits.imag)}\n")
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

    # Carrier, amplitude and noise
    amplitude = np.sqrt(10.0 ** (args.cn0 / 10.0) * 2.0 / INPUT_RATE)
    carrier = np.exp(1j * (2.0 * np.pi * (IF_HZ + doppler) * n / INPUT_RATE + phase0))
    noise = rng.normal(0.0, 1.0, INPUT_SAMPLES) + 1j * rng.normal(0.0, 1.0, INPUT_SAMPLES)
    received = amplitude * sign * carrier + noise

    # Step the front-end gain, as an AGC change would
    if args.gain_step:
        at, gain = args.gain_step.split(":")
        received[int(at):] *= float(gain)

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


def resample(samples, start, phase, shift, exact=False, requantize=True):
    """Mix and resample as specified, or exactly when asked.

    The exact form mixes with a true exponential, averages over a window of exactly 5115/512
    inputs centred on the output instant, and keeps the sums in floating point. Without
    requantization the specified sums are kept in floating point.
    """
    count = BLOCKS * POINTS
    n = np.arange(start, samples.shape[0], dtype=np.int64)
    i = samples[start:, 0]
    q = samples[start:, 1]
    if exact:
        turns = ((n - start) * center_fcw()) % 2**32 / 2.0**32
        x = (i + 1j * q) * np.exp(-2j * np.pi * turns) * MIXER_AMPLITUDE
        cumulative = np.concatenate([[0], np.cumsum(x)])
        span = RATE_DOWN / RATE_UP
        centres = (np.arange(count) * RATE_DOWN - phase) / RATE_UP

        def integral(t):
            t = np.maximum(t, 0.0)
            whole = np.floor(t).astype(np.int64)
            return cumulative[whole] + (t - whole) * x[whole]

        return (integral(centres + 0.5 * span) - integral(centres - 0.5 * span)) / 2.0**shift
    # Start the mixer at phase 0
    index = (((n - start) * center_fcw()) % 2**32) >> 26
    angle = 2.0 * np.pi * np.arange(64) / 64
    cosine = np.floor(MIXER_AMPLITUDE * np.cos(angle) + 0.5)[index]
    sine = np.floor(MIXER_AMPLITUDE * np.sin(angle) + 0.5)[index]
    x = (i * cosine + q * sine) + 1j * (q * cosine - i * sine)
    # Find each output's last input
    # Output m ends where the phase 512 (k + 1) + phase first reaches 5115.
    k = np.arange(x.shape[0])
    dumps = np.nonzero(((phase + RATE_UP * (k + 1)) // RATE_DOWN) >
                       ((phase + RATE_UP * k) // RATE_DOWN))[0]
    cumulative = np.concatenate([[0], np.cumsum(x)])
    ends = dumps[:count] + 1
    begins = np.concatenate([[0], ends[:-1]])
    sums = cumulative[ends] - cumulative[begins]
    scale = 2.0 ** shift
    if not requantize:
        return sums / scale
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


def store_mantissas(spectrum):
    """Round a spectrum to 8-bit mantissas with one exponent, as the spectra RAM holds it."""
    largest = int(max(np.abs(spectrum.real).max(), np.abs(spectrum.imag).max()))
    exponent = max(0, largest.bit_length() - 7)
    scale = 2.0 ** exponent
    re = np.clip(np.floor(spectrum.real / scale + 0.5), -127, 127)
    im = np.clip(np.floor(spectrum.imag / scale + 0.5), -127, 127)
    return re + 1j * im, exponent


TWIDDLE_SCALE = 2**15
CORE_BITS = 18
BIT_REVERSED = np.array([int(f"{t:014b}"[::-1], 2) for t in range(POINTS)])


def halve(value):
    """(value + bit 1 of value) >> 1, which is value / 2 rounded half to even."""
    return (value + ((value >> 1) & 1)) >> 1


def round_fraction(value, bits):
    """Drop the low bits of value, rounding half to even."""
    return (value + (1 << (bits - 1)) - 1 + ((value >> bits) & 1)) >> bits


def twiddle_table():
    """The first-octant table of bbp_acq_twiddle_rom: cosine and sine, 2^15 scale."""
    angle = 2.0 * np.pi * np.arange(POINTS // 8 + 1) / POINTS
    cosine = np.floor(TWIDDLE_SCALE * np.cos(angle) + 0.5).astype(np.int64)
    sine = np.floor(TWIDDLE_SCALE * np.sin(angle) + 0.5).astype(np.int64)
    return cosine, sine


def core_twiddles(exponent):
    """Twiddle W^exponent as the core unfolds it from the first octant."""
    table_cosine, table_sine = twiddle_table()
    quadrant = exponent >> 12
    index = exponent & 4095
    mirror = index > 2048
    index = np.where(mirror, 4096 - index, index)
    cosine = np.where(mirror, table_sine[index], table_cosine[index])
    sine = np.where(mirror, table_cosine[index], table_sine[index])
    w_re = np.choose(quadrant, [cosine, -sine, -cosine, sine])
    w_im = np.choose(quadrant, [-sine, -cosine, sine, cosine])
    return w_re, w_im


def core_fft(frame):
    """Bit-exact model of bbp_acq_fft: radix-2^2 decimation in frequency over 14 stages.

    The frame holds integers already placed in the 18-bit word. The result is in natural bin
    order and equals the core's output, the transform divided by 16,384 with every rounding.
    """
    stages = POINTS.bit_length() - 1
    re = frame.real.astype(np.int64)
    im = frame.imag.astype(np.int64)
    position = np.arange(POINTS, dtype=np.int64)
    limit = 2**(CORE_BITS - 1)
    for stage in range(stages):
        span = POINTS >> (stage + 1)
        re = re.reshape(-1, 2, span)
        im = im.reshape(-1, 2, span)
        a_re, a_im, b_re, b_im = re[:, 0], im[:, 0], re[:, 1], im[:, 1]

        # Multiply by -j in odd groups
        if stage % 2 == 1:
            odd = (np.arange(re.shape[0]) % 2 == 1)[:, None]
            b_re, b_im = np.where(odd, b_im, b_re), np.where(odd, -b_re, b_im)
        re = np.stack([halve(a_re + b_re), halve(a_re - b_re)], 1).reshape(-1)
        im = np.stack([halve(a_im + b_im), halve(a_im - b_im)], 1).reshape(-1)

        # Rotate after every pair but the last
        if stage % 2 == 1 and stage < stages - 1:
            pair = (stage - 1) // 2
            sub_bits = stages - 2 - 2 * pair
            n3 = position & ((1 << sub_bits) - 1)
            k1 = (position >> (sub_bits + 1)) & 1
            k2 = (position >> sub_bits) & 1
            exponent = ((n3 * k1 + 2 * n3 * k2) << (2 * pair)) & (POINTS - 1)
            w_re, w_im = core_twiddles(exponent)
            product_re = re * w_re - im * w_im
            product_im = re * w_im + im * w_re
            re = round_fraction(product_re, 15)
            im = round_fraction(product_im, 15)
        if np.abs(re).max() >= limit or np.abs(im).max() >= limit:
            raise ValueError(f"core FFT model overflows 18 bits at stage {stage}")
    out = np.empty(POINTS, dtype=complex)
    out[BIT_REVERSED] = re + 1j * im
    return out


class Search:
    """One search over a snapshot with a chosen set of fixed-point steps.

    With no steps it is the ideal floating-point search: float FFTs, no spectrum rounding.
    Steps: 'store' rounds the spectra to 8-bit mantissas with block exponents, 'halve' runs the
    transforms through the bit-exact model of the core, with its halving at every stage.
    """

    def __init__(self, snapshot, code, short, steps=()):
        self.steps = set(steps)
        self.code = code
        self.short = short
        self.blocks = snapshot.reshape(BLOCKS, POINTS)
        self.spectra = []
        exponents = []
        for block in self.blocks:
            spectrum = self.forward(block * (2**13 if 'halve' in self.steps else 1))
            if 'store' in self.steps:
                spectrum, exponent = store_mantissas(spectrum)
            else:
                exponent = 0
            self.spectra.append(spectrum)
            exponents.append(exponent)
        self.exponents = exponents
        self.top = max(exponents)
        self.reference, self.reference_exponent = self.replica_spectrum(replica(code, short))

    def forward(self, frame):
        if 'halve' in self.steps:
            return core_fft(frame)
        return np.fft.fft(frame)

    def replica_spectrum(self, frame):
        spectrum = self.forward(frame * (2**16 if 'halve' in self.steps else 1))
        if 'store' in self.steps:
            return store_mantissas(spectrum)
        return spectrum, 0

    def block_power(self, block, rotated):
        product = self.spectra[block] * np.conj(rotated)
        if 'store' in self.steps:
            # Align to the largest exponent
            # Rounding is half to even.
            shift = self.top - self.exponents[block]
            if shift:
                product = (round_fraction(product.real.astype(np.int64), shift) +
                           1j * round_fraction(product.imag.astype(np.int64), shift))
        if 'halve' in self.steps:
            swapped = (product.imag + 1j * product.real) * 4
            out = core_fft(swapped)
            power = np.minimum(out.real**2 + out.imag**2, 2.0**32 - 1)
        else:
            power = np.abs(np.fft.ifft(product)) ** 2
        return power

    def surface(self, b):
        rotated = np.roll(self.reference, b)
        total = np.zeros(POINTS)
        for block in range(BLOCKS):
            total += self.block_power(block, rotated)
        return np.minimum(total, 2.0**32 - 1) if 'halve' in self.steps else total

    def run(self, first_bin, count):
        bins = np.arange(first_bin, first_bin + count)
        self.bins = bins
        self.surfaces = np.array([self.surface(b) for b in bins])
        flat = int(np.argmax(self.surfaces))
        self.peak_index, self.peak_phase = divmod(flat, POINTS)
        return self

    def overlay_metric(self):
        """Plain and flipped powers of b* - 1, b*, b* + 1 at n*, the stronger kept per block."""
        phase = self.peak_phase
        flipped = replica(self.code, self.short) * np.where(
            np.arange(POINTS) < (POINTS - phase) % POINTS, -1.0, 1.0)
        flipped_reference, flipped_exponent = self.replica_spectrum(flipped)
        drop = 2 * (flipped_exponent - self.reference_exponent)
        metric = []
        for offset in (-1, 0, 1):
            b = int(self.bins[self.peak_index]) + offset
            total = 0.0
            for block in range(BLOCKS):
                plain = self.block_power(block, np.roll(self.reference, b))[phase]
                flip = self.block_power(block, np.roll(flipped_reference, b))[phase]
                if 'store' in self.steps:
                    plain = np.floor(plain / 2.0**max(drop, 0))
                    flip = np.floor(flip / 2.0**max(-drop, 0))
                total += max(plain, flip)
            metric.append(total)
        return metric


def refine(search, metric, delay):
    """Refined code phase (samples) and Doppler (bins), and the reported bin and code phase.

    The code phase uses the peak bin at n* - 1, n* and n* + 1, the Doppler uses the overlay
    metrics of both neighbours of the peak bin, or of the moved bin and the peak bin when the
    overlay rule moves it. The delay moves the code phase later, by half a sample for the
    integrate-and-dump window and by none for an exact one.
    """
    surface = search.surfaces[search.peak_index]
    n = search.peak_phase
    peak = surface[n]
    before = surface[(n - 1) % POINTS]
    after = surface[(n + 1) % POINTS]
    divisor = peak - min(before, after)
    offset = np.floor(128 * abs(after - before) / divisor) if divisor > 0 else 0.0
    code = (256 * n + 256 * delay + (offset if after >= before else -offset)) % 2**22
    reported_phase = int(np.floor((code + 128) / 256)) % POINTS
    chosen = overlay_choice(metric)
    if chosen == 1:
        # Both neighbours of the peak bin
        # The offset stays within half a bin.
        above = metric[2] >= metric[0]
        strong, weak = (metric[2], metric[0]) if above else (metric[0], metric[2])
        roots = np.sqrt(strong) + np.sqrt(weak)
        step = min(128.0, np.floor(256 * (np.sqrt(strong) - np.sqrt(weak)) / roots)) \
            if roots > 0 else 0.0
    else:
        # The moved bin and the peak bin
        above = chosen == 0
        roots = np.sqrt(metric[chosen]) + np.sqrt(metric[1])
        step = np.floor(256 * np.sqrt(metric[1]) / roots) if roots > 0 else 0.0
    reported_bin = int(search.bins[search.peak_index]) + chosen - 1
    doppler = reported_bin + (step if above else -step) / 256
    return reported_bin, reported_phase, code / 256, doppler


def overlay_choice(metric):
    if metric[0] > metric[1] and metric[0] >= metric[2]:
        return 0
    if metric[2] > metric[1] and metric[2] > metric[0]:
        return 2
    return 1


def truth(meta, start, phase, short):
    period = meta["period"]
    first_epoch = meta["chip0"] + np.ceil((start - meta["chip0"]) / period) * period
    truth_phase = ((first_epoch - start) * RATE_UP + phase) / RATE_DOWN
    truth_phase = truth_phase % (SHORT_PERIOD_SAMPLES if short else POINTS)
    truth_bin = int(np.floor(meta["doppler"] / BIN_HZ + 0.5))
    return truth_bin, truth_phase


def wrap(value, period):
    return (value + period / 2) % period - period / 2


def judge(search, metric, truth_bin, truth_phase, period, delay, refined=True):
    """Reported bin and phase of a search and whether they are right."""
    scan_bin = int(search.bins[search.peak_index])
    chosen_bin, phase, _, _ = refine(search, metric, delay)
    if not refined:
        phase = search.peak_phase
    error = wrap(phase - truth_phase, period)
    hit = chosen_bin == truth_bin and abs(error) <= 1.0
    return chosen_bin, scan_bin, error, hit


def load_case(args):
    meta = read_meta(args.work)
    samples = np.loadtxt(os.path.join(args.work, "samples.txt"), dtype=np.int64)
    words = [int(line, 16) for line in open(os.path.join(args.work, "code.txt"), encoding="ascii")]
    chips = SHORT_CHIPS if args.short else CHIPS
    code = np.array([(words[c // 32] >> (c % 32)) & 1 for c in range(chips)])
    return meta, samples, code


def check(args):
    """Truth, NumPy surface statistics and the ideal search for the snapshot the design captured."""
    meta, samples, code = load_case(args)
    snapshot = resample(samples, args.start, args.phase, args.shift)
    search = Search(snapshot, code, args.short).run(args.first_bin, args.bins)
    surfaces = search.surfaces
    bins = search.bins
    peak_index, peak_phase = search.peak_index, search.peak_phase
    peak = surfaces[peak_index, peak_phase]
    best_per_bin = surfaces.max(axis=1)
    others = np.delete(best_per_bin, peak_index)
    runner_up = others.max() if len(others) else 0.0
    previous = surfaces[peak_index - 1, peak_phase] if peak_index > 0 else 0.0
    following = surfaces[peak_index + 1, peak_phase] if peak_index + 1 < len(bins) else 0.0
    distance = np.abs(((np.arange(POINTS) - peak_phase + POINTS // 2) % POINTS) - POINTS // 2)
    second = surfaces[peak_index][distance > CHIP_SAMPLES].max()
    total = surfaces[peak_index].sum()
    metric = search.overlay_metric()
    rule_bin, reported_phase, refined_phase, refined_doppler = refine(search, metric, 0.5)
    truth_bin, truth_phase = truth(meta, args.start, args.phase, args.short)
    period = SHORT_PERIOD_SAMPLES if args.short else POINTS
    if args.surface_bin is not None:
        # Peak bin cells and their bound
        index = args.surface_bin - args.first_bin
        bound = SurfaceBound(snapshot.reshape(BLOCKS, POINTS), np.fft.fft(replica(code, args.short)))
        cells = search.surfaces[index] * 2.0**(6 - bound.exponent)
        peak_cell = peak * 2.0**(6 - bound.exponent)
        limit = bound.ratio(cells, peak_cell)

        # Bit-exact peak bin cells
        fixed = Search(snapshot, code, args.short, ("store", "halve"))
        exact = fixed.surface(args.surface_bin)
        np.savetxt(os.path.join(args.work, "surface.txt"),
                   np.stack([search.surfaces[index] / peak, limit, exact], 1),
                   fmt=["%.6f", "%.6f", "%d"])
        shifts = [fixed.top - exponent for exponent in fixed.exponents]
        with open(os.path.join(args.work, "shifts.txt"), "w", encoding="ascii") as handle:
            handle.write(" ".join(str(shift) for shift in shifts) + "\n")
        print(f"acq_model: bit-exact surface of bin {args.surface_bin}, largest cell "
              f"{int(exact.max())} at code phase {int(np.argmax(exact))}, block alignment "
              f"shifts {shifts}")

    # Ideal search
    # Exact resampling, no requantization and a float FFT, on the same grid and rule.
    ideal = Search(resample(samples, args.start, args.phase, args.shift, exact=True), code,
                   args.short).run(args.first_bin, args.bins)
    ideal_bin, _, ideal_error, ideal_hit = judge(ideal, ideal.overlay_metric(), truth_bin,
                                                 truth_phase, period, 0.0)
    _, _, _, ideal_hit_unrefined = judge(ideal, ideal.overlay_metric(), truth_bin, truth_phase,
                                         period, 0.0, refined=False)

    with open(os.path.join(args.work, "expect.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{truth_bin} {truth_phase:.4f}\n")
        handle.write(f"{rule_bin} {peak_phase} {int(bins[peak_index])}\n")
        handle.write(f"{previous / peak:.6f} {following / peak:.6f} {second / peak:.6f} "
                     f"{total / peak:.6f} {peak / runner_up if runner_up else 1e9:.6f}\n")
        handle.write(f"{ideal_bin} {ideal.peak_phase} {int(ideal_hit)} "
                     f"{int(ideal_hit_unrefined)}\n")
        margin = abs(metric[2] - metric[0]) / max(metric)
        handle.write(f"{reported_phase} {refined_phase:.4f} {refined_doppler:.4f} {margin:.4f}\n")
    print(f"acq_model: truth bin {truth_bin} phase {truth_phase:.2f}; NumPy peak bin "
          f"{int(bins[peak_index])} phase {peak_phase}, peak over next bin {peak / runner_up:.2f}, "
          f"overlay rule bin {rule_bin}, refined phase {refined_phase:.3f} Doppler "
          f"{refined_doppler:.3f} bins; ideal search bin {ideal_bin} "
          f"({'hit' if ideal_hit else 'miss'})")


def losses(args):
    """Swap one step at a time between the specified and the ideal search for one seed."""
    meta, samples, code = load_case(args)
    truth_bin, truth_phase = truth(meta, args.start, args.phase, args.short)
    period = SHORT_PERIOD_SAMPLES if args.short else POINTS
    variants = [
        ("specified", dict(exact=False), ()),
        ("specified without requantization", dict(exact=False, requantize=False), ()),
        ("exact resampling with requantization", dict(exact=True), ("requantize",)),
        ("specified with stored spectra", dict(exact=False), ("store",)),
        ("specified with stored spectra and halving", dict(exact=False), ("store", "halve")),
        ("ideal", dict(exact=True), ()),
    ]
    print(f"losses: seed work {args.work}, truth bin {truth_bin} phase {truth_phase:.3f} "
          f"Doppler {meta['doppler']:.1f} Hz")
    for name, resampling, steps in variants:
        snapshot = resample(samples, args.start, args.phase, args.shift, **resampling)
        if "requantize" in steps:
            snapshot = np.clip(np.floor(snapshot.real + 0.5), -7, 7) + 1j * np.clip(
                np.floor(snapshot.imag + 0.5), -7, 7)
        search = Search(snapshot, code, args.short, steps).run(args.first_bin, args.bins)
        metric = search.overlay_metric()
        delay = 0.0 if resampling["exact"] else 0.5
        chosen, scan_bin, error, hit = judge(search, metric, truth_bin, truth_phase, period, delay,
                                             refined=args.refined)
        surface = search.surfaces[search.peak_index]
        n = search.peak_phase
        neighbours = [surface[(n + d) % POINTS] / surface[n] for d in (-1, 1)]
        rows = search.surfaces[:, n] / surface[n]
        index = search.peak_index
        print(f"losses: {name}: scan bin {scan_bin} rule bin {chosen} phase {n} "
              f"(error {error:+.3f}) {'hit' if hit else 'miss'}; bins -1/+1 at n* "
              f"{rows[index - 1] if index > 0 else 0:.3f}/"
              f"{rows[index + 1] if index + 1 < len(rows) else 0:.3f}; phases -1/+1 "
              f"{neighbours[0]:.3f}/{neighbours[1]:.3f}; overlay metric "
              + " ".join(f"{m / max(metric):.3f}" for m in metric))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["fft", "signal", "check", "losses"])
    parser.add_argument("--work", default="build/acq")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cn0", type=float, default=40.0)
    parser.add_argument("--doppler", type=float, default=None)
    parser.add_argument("--chip0", type=float, default=None)
    parser.add_argument("--overlay", default="")
    parser.add_argument("--short", action="store_true")
    parser.add_argument("--gain-step", dest="gain_step", default="",
                        help="SAMPLE:GAIN scales the input from that sample on")
    parser.add_argument("--start", type=int, default=0)
    parser.add_argument("--phase", type=int, default=0)
    parser.add_argument("--shift", type=int, default=6)
    parser.add_argument("--first-bin", dest="first_bin", type=int, default=-40)
    parser.add_argument("--bins", type=int, default=81)
    parser.add_argument("--surface-bin", dest="surface_bin", type=int, default=None)
    parser.add_argument("--refined", action="store_true")
    args = parser.parse_args()
    if args.command == "fft":
        fft_vectors(args.work)
    elif args.command == "signal":
        signal(args)
    elif args.command == "check":
        check(args)
    else:
        losses(args)


if __name__ == "__main__":
    main()
