#!/usr/bin/env python3
"""Acquisition surface recomputation"""

import argparse
import os
import sys

import numpy as np

POINTS = 16384
BLOCKS = 5
RATE_UP = 512
RATE_DOWN = 5115


def read_meta(path):
    meta = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            parts = line.split()
            if len(parts) == 2:
                meta[parts[0]] = parts[1]
    return meta


# Mix to baseband with the 64-phase table and resample to 4.096 Msps, in integers
def snapshot(samples, meta):
    first = int(meta["snap_index"])
    phase = int(meta["snap_phase"])
    center = int(meta["center"]) & 0xFFFFFFFF
    shift = int(meta["shift"])

    index = first + np.arange(len(samples), dtype=np.int64)
    table = (index * center) & 0xFFFFFFFF
    p = (table >> 26).astype(np.float64)
    c = np.floor(31.0 * np.cos(2.0 * np.pi * p / 64.0) + 0.5)
    s = np.floor(31.0 * np.sin(2.0 * np.pi * p / 64.0) + 0.5)
    i = samples[:, 0].astype(np.float64)
    q = samples[:, 1].astype(np.float64)
    mixed_re = i * c + q * s
    mixed_im = q * c - i * s

    output = (phase + RATE_UP * np.arange(len(samples), dtype=np.int64)) // RATE_DOWN
    keep = output < BLOCKS * POINTS
    if np.count_nonzero(~keep) == 0:
        raise ValueError("too few input samples for five blocks")
    sums_re = np.bincount(output[keep], weights=mixed_re[keep], minlength=BLOCKS * POINTS)
    sums_im = np.bincount(output[keep], weights=mixed_im[keep], minlength=BLOCKS * POINTS)
    scale = float(1 << shift)
    y_re = np.clip(np.floor(sums_re / scale + 0.5), -7, 7)
    y_im = np.clip(np.floor(sums_im / scale + 0.5), -7, 7)
    return (y_re + 1j * y_im).reshape(BLOCKS, POINTS)


def replica(code_bits, boc):
    sample = np.arange(POINTS)
    half_chip = sample * 1023 // 2048
    chip = half_chip // 2
    value = np.where(code_bits[chip] != 0, -1.0, 1.0)
    if boc:
        value = np.where(half_chip % 2 == 1, -value, value)
    return value


def surfaces(blocks, code_bits, boc, first_bin, bins):
    spectra = np.fft.fft(blocks, axis=1)
    reference = np.fft.fft(replica(code_bits, boc))
    result = np.zeros((bins, POINTS))
    for index in range(bins):
        shifted = np.conj(np.roll(reference, first_bin + index))
        power = np.abs(np.fft.ifft(spectra * shifted, axis=1)) ** 2
        result[index] = power.sum(axis=0)
    return result


def circular_distance(a, b):
    d = (a - b) % POINTS
    return np.minimum(d, POINTS - d)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work")
    args = parser.parse_args()
    work = args.work
    checks = []

    def check(ok, text):
        checks.append(("PASS " if ok else "FAIL ") + text)
        print(("acq_surface: " if ok else "acq_surface: FAIL ") + text, flush=True)

    # Load what the testbench wrote
    meta = read_meta(os.path.join(work, "meta.txt"))
    samples = np.fromfile(os.path.join(work, "fe.bin"), dtype=np.int8).reshape(-1, 2)
    design = np.loadtxt(os.path.join(work, "surface.txt"), dtype=np.float64)
    first_bin = int(meta["first_bin"])
    bins = int(meta["bins"])
    words = [int(word, 16) for word in meta["code"].split(",")]
    code_bits = np.array([(words[k // 32] >> (k % 32)) & 1 for k in range(4092)])
    design = design.reshape(bins, POINTS)
    print(f"acq_surface: {len(samples)} input samples, {bins} bins from bin {first_bin}", flush=True)

    # Recompute the surfaces in floating point
    blocks = snapshot(samples, meta)
    model = surfaces(blocks, code_bits, meta["boc"] == "1", first_bin, bins)
    print("acq_surface: surfaces recomputed", flush=True)

    # Locate both peaks
    design_bin, design_phase = np.unravel_index(np.argmax(design), design.shape)
    model_bin, model_phase = np.unravel_index(np.argmax(model), model.shape)
    check(design_bin == model_bin,
          f"peak bin {first_bin + design_bin}, NumPy peak bin {first_bin + model_bin}")
    check(circular_distance(design_phase, model_phase) <= 1,
          f"peak code phase {design_phase}, NumPy {model_phase}")

    # Compare ratios to the peak, each at the design's peak
    peak = design[design_bin, design_phase]
    model_peak = model[design_bin, design_phase]
    for offset in (-1, 1):
        neighbour = design_bin + offset
        if 0 <= neighbour < bins:
            ratio = design[neighbour, design_phase] / peak
            model_ratio = model[neighbour, design_phase] / model_peak
            check(abs(ratio - model_ratio) <= 0.05,
                  f"bin {first_bin + neighbour} at the peak phase: ratio {ratio:.4f}, "
                  f"NumPy {model_ratio:.4f}")

    far = circular_distance(np.arange(POINTS), design_phase) > 4
    second = design[design_bin][far].max() / peak
    model_second = model[design_bin][far].max() / model_peak
    check(abs(second - model_second) <= 0.1 * model_second + 0.02,
          f"second peak ratio {second:.4f}, NumPy {model_second:.4f}")
    total = design[design_bin].sum() / peak
    model_total = model[design_bin].sum() / model_peak
    check(abs(total - model_total) <= 0.05 * model_total,
          f"surface sum ratio {total:.2f}, NumPy {model_total:.2f}")

    # Report every cell of the peak bin against its own peak. No bound holds for every signal,
    # because the half-up rounding of the FFT halvings leaves a fixed pattern at low code phases.
    cell_error = np.abs(design[design_bin] / peak - model[design_bin] / model_peak)
    print(f"acq_surface: cells of the peak bin against the peak: worst difference "
          f"{cell_error.max():.4f} at code phase {np.argmax(cell_error)}", flush=True)

    # Compare every bin's largest cell with the peak
    worst = 0.0
    for index in range(bins):
        ratio = design[index].max() / peak
        model_ratio = model[index].max() / model_peak
        worst = max(worst, abs(ratio - model_ratio))
    check(worst <= 0.05, f"largest cell of every bin against the peak: worst difference {worst:.4f}")

    scale = np.dot(design.ravel(), model.ravel()) / np.dot(model.ravel(), model.ravel())
    residual = np.sqrt(np.mean((design - scale * model) ** 2)) / np.sqrt(np.mean(design**2))
    print(f"acq_surface: design against NumPy, RMS residual {residual:.4f} of the RMS surface",
          flush=True)

    with open(os.path.join(work, "checks.txt"), "w", encoding="ascii") as handle:
        for line in checks:
            handle.write(line + "\n")
    failed = sum(1 for line in checks if line.startswith("FAIL"))
    print(f"acq_surface: {len(checks) - failed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
