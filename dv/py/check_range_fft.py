#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import ctg_files as cf


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config", required=True)
    parser.add_argument("--input", required=True, help="CTGFIN01 export, the range FFT input")
    parser.add_argument("--output", required=True, help="CTGFFT02 export")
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
            model = mantissas[lane] * np.exp2(exponents[lane].astype(np.float64))
            signal = np.sum(np.abs(reference) ** 2)
            error = np.sum(np.abs(model - reference) ** 2)
            figures.append(10.0 * np.log10(signal / error) if error > 0 else np.inf)
            where = f"chirp {header['chirp']} lane {lane}"
            if np.min(exponents[lane]) < -16 or np.max(exponents[lane]) > 31:
                failures.append(f"{where}: exponent outside -16 to 31")
            parts = np.concatenate([mantissas[lane].real, mantissas[lane].imag])
            if np.min(parts) < -(1 << 17) or np.max(parts) >= 1 << 17:
                failures.append(f"{where}: mantissa outside 18 bits")
            if np.any(exponents[lane][:points // 2] != exponents[lane][points // 2:]):
                failures.append(f"{where}: bins k and k + N/2 differ in exponent")
    if figures:
        figures = np.array(figures)
        print(f"range FFT SQNR of X_k 2^e_k over {len(figures)} lane transforms: minimum {np.min(figures):.2f} dB, "
              f"median {np.median(figures):.2f} dB, floor {options.min_sqnr:.1f} dB")
        if np.min(figures) < options.min_sqnr:
            failures.append(f"minimum SQNR {np.min(figures):.2f} dB below {options.min_sqnr:.1f} dB")
    for text in failures[:20]:
        print("FAIL " + text)
    print(f"check_range_fft: {0 if failures else 1} passed, {1 if failures else 0} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
