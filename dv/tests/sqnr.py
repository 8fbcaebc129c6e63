#!/usr/bin/env python3
import sys

import numpy as np

TARGET_DB = 72.0


def load(path):
    words = np.fromfile(path, dtype="<i4")
    points, chirps, shift = (int(v) for v in words[:3])
    at = 3
    window = words[at:at + points].astype(np.int64)
    at += points
    lanes = []
    for _ in range(chirps * 16):
        x = words[at:at + 2 * points].reshape(points, 2).astype(np.int64)
        at += 2 * points
        output = words[at:at + 3 * points].reshape(points, 3).astype(np.int64)
        at += 3 * points
        y = output[:, :2]
        exponent = output[:, 2]
        cube = words[at:at + 2 * points].reshape(points, 2).astype(np.int64)
        at += 2 * points
        stream = words[at:at + 3 * points].reshape(points, 3).astype(np.int64)
        at += 3 * points
        lanes.append((x, exponent, y, cube, stream))
    if at != words.size:
        raise SystemExit(f"{path}: {words.size - at} words left over")
    return points, shift, window, lanes


def windowed(x, window):
    # The FFT input: rnd(a w, 15), round half up
    product = x * window[:, None]
    return np.floor_divide(product + (1 << 14), 1 << 15)


def figures(path):
    points, shift, window, lanes = load(path)
    signal = np.zeros(4)
    error = np.zeros(4)
    exact_count = 0
    for x, exponent, y, cube, stream in lanes:
        fft_input = windowed(x, window)
        reference = np.fft.fft(fft_input[:, 0] + 1j * fft_input[:, 1])
        model18 = (y[:, 0] + 1j * y[:, 1]) * 2.0 ** exponent.astype(np.float64)
        scaled = reference / 2.0 ** shift
        model16 = cube[:, 0] + 1j * cube[:, 1]
        decoded = stream[:, 0] + 1j * stream[:, 1]
        exact = stream[:, 2] == 0
        power = np.sum(np.abs(reference) ** 2)
        scaled_power = np.sum(np.abs(scaled) ** 2)
        signal += [power, scaled_power, scaled_power, scaled_power * exact.mean()]
        error += [np.sum(np.abs(model18 - reference) ** 2),
                  np.sum(np.abs(model16 - scaled) ** 2),
                  np.sum(np.abs(decoded - scaled) ** 2),
                  np.sum(np.abs(decoded[exact] - scaled[exact]) ** 2)]
        exact_count += int(exact.sum())
    with np.errstate(divide="ignore"):
        db = 10.0 * np.log10(signal / error)
    share = exact_count / (len(lanes) * points)
    return db, shift, len(lanes), share


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: sqnr.py UNITY_FILE HANN_FILE")
    unity, shift, transforms, share = figures(sys.argv[1])
    hann, _, _, hann_share = figures(sys.argv[2])
    rows = [
        ("model, 18-bit FFT output (X_k 2^e_k)", 0),
        ("model, 16-bit cube samples", 1),
        ("RTL stream, BFP decoded", 2),
        ("RTL stream, groups with exponent 0 only", 3),
    ]
    print(f"Range-FFT SQNR against NumPy float64, N = 1024, {transforms} lane transforms, RANGE_SHIFT {shift}")
    print(f"  {'output':44s} {'unity':>9s} {'Hann':>9s}")
    for name, index in rows:
        print(f"  {name:44s} {unity[index]:8.2f}  {hann[index]:8.2f}")
    print(f"  groups with exponent 0: {100 * share:.1f} % (unity), {100 * hann_share:.1f} % (Hann)")
    print("  The last row takes the error of the exactly coded bins as the error density of every bin.")
    if unity[0] < TARGET_DB:
        print(f"SQNR {unity[0]:.2f} dB at the 18-bit output is below the {TARGET_DB} dB target")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
