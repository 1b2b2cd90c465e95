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


# Mix and resample in integers
# The 64-phase table mixes to baseband and the resampler runs at 4.096 Msps.
def snapshot(samples, meta):
    phase = int(meta["snap_phase"])
    center = int(meta["center"]) & 0xFFFFFFFF
    shift = int(meta["shift"])

    # Count the mixer phase
    index = np.arange(len(samples), dtype=np.int64)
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


def compare_front_end(model, design):
    """Count the samples where the design's front end differs from the model's, and the first."""
    if design.shape != model.shape:
        return -1, None
    differ = np.nonzero(np.any(design != model, axis=1))[0]
    return len(differ), (int(differ[0]) if len(differ) else None)


def exact_surfaces(blocks, code_bits, boc, first_bin, bins):
    """Surfaces of the bit-exact acquisition model (stored spectra and the core's roundings)."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "units",
                                    "acq"))
    import acq_model  # pylint: disable=import-outside-toplevel

    search = acq_model.Search(blocks.reshape(-1), code_bits, False, ("store", "halve"))
    if not boc:
        raise ValueError("the bit-exact comparison is written for a BOC(1,1) replica")
    return np.array([search.surface(first_bin + index) for index in range(bins)])


def replica(code_bits, boc):
    sample = np.arange(POINTS)
    half_chip = sample * 1023 // 2048
    chip = half_chip // 2
    value = np.where(code_bits[chip] != 0, -1.0, 1.0)
    if boc:
        value = np.where(half_chip % 2 == 1, -value, value)
    return value


def surfaces(blocks, reference, first_bin, bins):
    spectra = np.fft.fft(blocks, axis=1)
    result = np.zeros((bins, POINTS))
    for index in range(bins):
        shifted = np.conj(np.roll(reference, first_bin + index))
        power = np.abs(np.fft.ifft(spectra * shifted, axis=1)) ** 2
        result[index] = power.sum(axis=0)
    return result


def spectrum_exponent(spectrum):
    """Block exponent of a stored spectrum, max(0, L - 7) for the bit length L of its largest part."""
    largest = int(max(np.abs(spectrum.real).max(), np.abs(spectrum.imag).max()))
    return max(0, largest.bit_length() - 7)


def transform_noise():
    """Error variance one core transform adds per complex output, in output LSB^2.

    Each halving rounds half to even (variance 1/4 per complex value) and each twiddle product
    rounds a 15-bit fraction (variance 1/6). Every later stage halves the variance again.
    """
    stages = POINTS.bit_length() - 1
    halvings = sum(0.25 / 2**(stages - 1 - stage) for stage in range(stages))
    twiddles = sum((1.0 / 6.0) / 2**(stages - 1 - stage) for stage in range(1, stages - 1, 2))
    return halvings + twiddles


class SurfaceBound:
    """Bound on the deviation of the design's surface from the floating-point surface.

    All values are in units of the design's surface cells. The error of one block's correlation
    output has zero mean and variance sigma2, formed from the 8-bit mantissas, the product
    alignment and the rounding inside the 18-bit core, all of which round half to even.
    """

    DEVIATIONS = 6.0

    def __init__(self, blocks, reference):
        noise = transform_noise()
        spectra = np.fft.fft(blocks, axis=1) * 2.0**13 / POINTS
        replica_spectrum = reference * 2.0**16 / POINTS
        exponents = [spectrum_exponent(spectrum) for spectrum in spectra]
        top = max(exponents)
        replica_exponent = spectrum_exponent(replica_spectrum)
        self.exponent = 2 * (top + replica_exponent)
        replica_power = np.mean(np.abs(replica_spectrum)**2) / 4.0**replica_exponent
        replica_noise = 1.0 / 6.0 + noise / 4.0**replica_exponent
        sigma2 = []
        for spectrum, exponent in zip(spectra, exponents):
            shift = top - exponent
            power = np.mean(np.abs(spectrum)**2) / 4.0**top
            block_noise = (1.0 / 6.0 + noise / 4.0**exponent) / 4.0**shift
            product_noise = replica_power * block_noise + power * replica_noise
            product_noise += block_noise * replica_noise
            if shift:
                product_noise += 0.25
            sigma2.append(16.0 * product_noise / POINTS + noise)
        self.sigma2 = max(sigma2)

    def cell(self, value):
        """Largest error of a cell whose floating-point value is value, both in cell units."""
        sigma2 = self.sigma2
        spread = self.DEVIATIONS * np.sqrt(2.0 * sigma2 * value + BLOCKS * sigma2**2)
        return BLOCKS * sigma2 + spread

    def ratio(self, value, peak):
        """Largest difference between the two surfaces, each divided by its value at the peak."""
        peak_error = self.cell(np.float64(peak))
        return (self.cell(value) + value / peak * peak_error) / (peak - peak_error)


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

    # Compare front-end samples
    design_path = os.path.join(work, "fe_design.txt")
    if os.path.exists(design_path):
        delivered = np.loadtxt(design_path, dtype=np.int64).reshape(-1, 2)
        count, first = compare_front_end(samples.astype(np.int64), delivered)
        where = ""
        if first is not None:
            where = (f", first at time index {int(meta['snap_index']) + first}: model "
                     f"{tuple(samples[first])}, design {tuple(delivered[first])}")
        check(count == 0, f"design's front-end samples against the model's: {count} of "
              f"{len(samples)} differ{where}")
    else:
        check(False, "design's front-end samples not written, comparison not run")
        delivered = samples

    # Check the surfaces bit for bit
    # The snapshot is rebuilt from the samples the design took.
    blocks = snapshot(delivered, meta)
    exact = exact_surfaces(blocks, code_bits, meta["boc"] == "1", first_bin, bins)
    unequal = np.count_nonzero(exact != design)
    worst = np.unravel_index(np.argmax(np.abs(exact - design)), design.shape)
    check(unequal == 0,
          f"design cells equal to the bit-exact model: {design.size - unequal} of {design.size}, "
          f"largest difference {np.abs(exact - design).max():.0f} in bin {first_bin + worst[0]} "
          f"at code phase {worst[1]} (design {design[worst]:.0f}, model {exact[worst]:.0f})")

    # Recompute the surfaces in floating point
    reference = np.fft.fft(replica(code_bits, meta["boc"] == "1"))
    model = surfaces(blocks, reference, first_bin, bins)
    print("acq_surface: surfaces recomputed", flush=True)

    # Locate both peaks
    design_bin, design_phase = np.unravel_index(np.argmax(design), design.shape)
    model_bin, model_phase = np.unravel_index(np.argmax(model), model.shape)
    check(design_bin == model_bin,
          f"peak bin {first_bin + design_bin}, NumPy peak bin {first_bin + model_bin}")
    check(circular_distance(design_phase, model_phase) <= 1,
          f"peak code phase {design_phase}, NumPy {model_phase}")

    # Compare ratios to the peak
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

    # Check the exponent scale
    bound = SurfaceBound(blocks, reference)
    cells = model * 2.0**(6 - bound.exponent)
    scale = design.sum() / cells.sum()
    check(abs(scale - 1.0) <= 0.05,
          f"design over NumPy surface total {scale:.4f} with surface exponent {bound.exponent}")

    # Check every cell's bound
    deviation = np.abs(design / peak - model / model_peak)
    limit = bound.ratio(cells, cells[design_bin, design_phase])
    used = deviation / limit
    worst_bin, worst_phase = np.unravel_index(np.argmax(used), used.shape)
    peak_bin_worst = int(np.argmax(deviation[design_bin]))
    print(f"acq_surface: error variance {bound.sigma2:.3f} per block and cell, peak "
          f"{cells[design_bin, design_phase]:.0f} cell units", flush=True)
    print(f"acq_surface: cells of the peak bin against the peak: worst difference "
          f"{deviation[design_bin].max():.4f} at code phase {peak_bin_worst}, bound there "
          f"{limit[design_bin, peak_bin_worst]:.4f}", flush=True)
    check(used.max() <= 1.0,
          f"every cell against the peak within the bound: worst {deviation[worst_bin, worst_phase]:.4f} "
          f"against {limit[worst_bin, worst_phase]:.4f} in bin {first_bin + worst_bin} at code "
          f"phase {worst_phase} ({used.max():.2f} of the bound)")

    # Compare bin maxima with the peak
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
