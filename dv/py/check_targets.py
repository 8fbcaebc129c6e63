#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import ctg_files as cf

TWO_PI = 2.0 * np.pi


def single_transmitter(mask):
    if mask == 0 or mask & (mask - 1):
        return None
    return mask.bit_length() - 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scene", required=True)
    parser.add_argument("--schedule", required=True, help="the model's schedule")
    parser.add_argument("--decimated", required=True, help="CTGDEC01 export of the model")
    parser.add_argument("--decimation", type=int, required=True)
    parser.add_argument("--slope", type=float)
    parser.add_argument("--adc-rate", type=float)
    parser.add_argument("--verbose", action="store_true")
    options = parser.parse_args()

    scene = cf.read_scene(options.scene)
    if options.slope is not None:
        scene.slope_hz_per_s = options.slope
    if options.adc_rate is not None:
        scene.adc_rate_hz = options.adc_rate
    fs = scene.adc_rate_hz
    rate = fs / options.decimation
    schedule = {(c["frame"], c["number"]): c for c in cf.read_schedule(options.schedule)}
    chirps = cf.read_chirp_samples(options.decimated)
    interfered = {index for sweep in scene.interferers for index in sweep.chirps}
    failures = []
    checks = 0

    def report(ok, text):
        nonlocal checks
        checks += 1
        if not ok:
            failures.append(text)
        if options.verbose or not ok:
            print(("PASS " if ok else "FAIL ") + text)

    for number, target in enumerate(scene.targets):
        az = np.radians(target.azimuth_deg)
        el = np.radians(target.elevation_deg)
        u = np.array([np.cos(el) * np.sin(az), np.sin(el)])
        doppler = scene.doppler_hz(target.velocity_mps)
        # 14-bit pins enter the datapath times four
        amplitude = 4.0 * cf.FULL_SCALE * 10.0 ** (target.amplitude_dbfs / 20.0)
        bin_errors, levels, residuals = [], [], []
        for header, samples in chirps:
            event = schedule[(header["frame"], header["chirp"])]
            m = single_transmitter(event["tx_en"])
            if m is None or event["index"] in interfered:
                continue
            points = len(samples)
            taper = np.hanning(points)
            times = (event["window"] - event["ramp"] + options.decimation * np.arange(points)) / fs
            code = event["phase"][m]
            for lane in range(cf.LANES):
                position = cf.transmitter_position(m) + cf.receiver_position(lane)
                early = position @ u
                delay = 2.0 * target.range_m / cf.LIGHT_SPEED - early / scene.carrier_hz
                frequency = scene.slope_hz_per_s * delay + doppler
                value = np.sum(taper * samples[:, lane] * np.exp(-1j * TWO_PI * frequency * times)) / np.sum(taper)
                levels.append(abs(value))
                residuals.append(np.angle(value) - TWO_PI * (doppler * event["ramp"] / fs + code / 64.0 - early))
                if lane == 0:
                    spectrum = np.abs(np.fft.fft(taper * samples[:, lane]))
                    expected = frequency / rate * points
                    around = [(int(round(expected)) + k) % points for k in range(-3, 4)]
                    best = max(around, key=lambda b: spectrum[b])
                    peak = spectrum[best] >= spectrum[(best - 1) % points] and spectrum[best] >= spectrum[(best + 1) % points]
                    error = (best - expected + points / 2) % points - points / 2
                    if not peak:
                        error = points
                    bin_errors.append(error)
        if not levels:
            report(False, f"target {number}: no chirp with a single transmitter")
            continue
        residuals = np.array(residuals)
        mean = np.angle(np.mean(np.exp(1j * residuals)))
        spread = np.max(np.abs((residuals - mean + np.pi) % TWO_PI - np.pi))
        level_db = 20.0 * np.log10(np.median(levels) / amplitude)
        worst = np.max(np.abs(bin_errors))
        report(worst <= 0.6, f"target {number}: spectral peak within {worst:.2f} bin of 2 S R / c")
        report(abs(level_db) < 0.5, f"target {number}: level {level_db:+.3f} dB after the front end")
        report(spread < 0.1, f"target {number}: Doppler and array phase spread {spread:.4f} rad")
    if checks == 0:
        report(False, "no target to check")
    print(f"check_targets: {checks - len(failures)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
