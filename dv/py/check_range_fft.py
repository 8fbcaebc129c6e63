#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import ctg_files as cf


def magnitude_bits(values):
    parts = np.concatenate([values.real, values.imag]).astype(np.int64)
    magnitude = np.where(parts >= 0, parts, -parts - 1)
    return int(np.bitwise_or.reduce(magnitude)).bit_length()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config", required=True)
    parser.add_argument("--input", required=True, help="CTGFIN01 export, the range FFT input")
    parser.add_argument("--output", required=True, help="CTGFFT01 export")
    parser.add_argument("--min-sqnr", type=float, required=True)
    options = parser.parse_args()

    config = cf.Config(options.config)
    points = config.fft_size
    weights = np.minimum(config.window[:points], 32768)

    inputs = cf.read_chirp_samples(options.input)
    outputs = cf.read_fft_output(options.output)
    failures = []
    if len(inputs) != len(outputs) or not inputs:
        failures.append(f"{len(inputs)} input chirps against {len(outputs)} output chirps")
    figures = []
    for (header, samples), (_, exponents, mantissas) in zip(inputs, outputs):
        if samples.shape[0] != points or mantissas.shape[1] != points:
            failures.append(f"chirp {header['chirp']}: {samples.shape[0]} points, config says {points}")
            continue
        for lane in range(cf.LANES):
            a_re = samples[:, lane].real.astype(np.int64)
            a_im = samples[:, lane].imag.astype(np.int64)
            if config.window_en:
                a_re = np.floor_divide(a_re * weights + 16384, 32768)
                a_im = np.floor_divide(a_im * weights + 16384, 32768)
            reference = np.fft.fft(a_re.astype(np.float64) + 1j * a_im.astype(np.float64))
            exponent = int(exponents[lane])
            model = mantissas[lane] * np.ldexp(1.0, exponent)
            signal = np.sum(np.abs(reference) ** 2)
            error = np.sum(np.abs(model - reference) ** 2)
            figures.append(10.0 * np.log10(signal / error) if error > 0 else np.inf)
            bits = magnitude_bits(mantissas[lane])
            if not -16 <= exponent <= 9:
                failures.append(f"chirp {header['chirp']} lane {lane}: exponent {exponent} outside -16 to 9")
            if bits > 17 or (bits < 17 and exponent != -16):
                failures.append(f"chirp {header['chirp']} lane {lane}: largest bin has {bits} magnitude bits")
    if figures:
        figures = np.array(figures)
        print(f"range FFT SQNR over {len(figures)} lane transforms: minimum {np.min(figures):.2f} dB, "
              f"median {np.median(figures):.2f} dB, floor {options.min_sqnr:.1f} dB")
        if np.min(figures) < options.min_sqnr:
            failures.append(f"minimum SQNR {np.min(figures):.2f} dB below {options.min_sqnr:.1f} dB")
    for text in failures[:20]:
        print("FAIL " + text)
    print(f"check_range_fft: {0 if failures else 1} passed, {1 if failures else 0} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
