#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import ctg_files as cf

TWO_PI = 2.0 * np.pi


def direction(target):
    az = np.radians(target.azimuth_deg)
    el = np.radians(target.elevation_deg)
    return np.array([np.cos(el) * np.sin(az), np.sin(el)])


def single_transmitter(chirp):
    mask = chirp["tx_en"]
    if mask == 0 or mask & (mask - 1):
        return None
    return mask.bit_length() - 1


def wrap(phase):
    return (phase + np.pi) % TWO_PI - np.pi


def check_targets(scene, chirps, segments, report):
    # Each channel of a single-transmitter chirp is demodulated at the
    # target's expected IF from the ramp start. Once the Doppler phase of the
    # ramp start, the phase code and the array phase are taken out, one
    # common phase must remain over every channel and chirp.
    fs = scene.adc_rate_hz
    slope = scene.slope_hz_per_s
    interfered = {index for sweep in scene.interferers for index in sweep.chirps}
    for number, target in enumerate(scene.targets):
        u = direction(target)
        doppler = scene.doppler_hz(target.velocity_mps)
        amplitude = cf.FULL_SCALE * 10.0 ** (target.amplitude_dbfs / 20.0)
        residuals = []
        levels = []
        peak_errors = []
        for chirp in chirps:
            m = single_transmitter(chirp)
            if m is None or chirp["index"] in interfered:
                continue
            length = chirp["window_len"]
            samples = cf.window_samples(segments, chirp["window"], length)
            fast = (chirp["window"] - chirp["ramp"] + np.arange(length)) / fs
            taper = np.hanning(length)
            code = chirp.get("phase", [0] * cf.TRANSMITTERS)[m]
            for lane in range(cf.LANES):
                position = cf.transmitter_position(m) + cf.receiver_position(lane)
                early = position @ u
                delay = 2.0 * target.range_m / cf.LIGHT_SPEED - early / scene.carrier_hz
                frequency = slope * delay + doppler
                probe = np.exp(-1j * TWO_PI * frequency * fast)
                value = np.sum(taper * samples[:, lane] * probe) / np.sum(taper)
                levels.append(abs(value))
                expected = doppler * chirp["ramp"] / fs + code / 64.0 - early
                residuals.append(np.angle(value) - TWO_PI * expected)
                if lane == 0:
                    spectrum = np.abs(np.fft.fft(taper * samples[:, lane]))
                    expected_bin = frequency / fs * length
                    centre = int(round(expected_bin)) % length
                    around = [(centre + k) % length for k in (-2, -1, 0, 1, 2)]
                    best = max(around, key=lambda b: spectrum[b])
                    left, mid, right = (np.log(spectrum[(best + k) % length] + 1e-30) for k in (-1, 0, 1))
                    bend = left - 2.0 * mid + right
                    offset = 0.5 * (left - right) / bend if bend != 0.0 else 0.0
                    measured = best + offset
                    error = (measured - expected_bin + length / 2) % length - length / 2
                    peak_errors.append(error)
        if not residuals:
            report(False, f"target {number}: no chirp with a single transmitter to check")
            continue
        residuals = np.array(residuals)
        mean = np.angle(np.mean(np.exp(1j * residuals)))
        spread = np.max(np.abs(wrap(residuals - mean)))
        level_db = 20.0 * np.log10(np.median(levels) / amplitude)
        worst_bin = np.max(np.abs(peak_errors))
        report(spread < 0.05, f"target {number}: phase spread over channels and chirps {spread:.4f} rad")
        report(abs(level_db) < 0.5, f"target {number}: level {level_db:+.3f} dB against the scene")
        report(worst_bin < 0.1, f"target {number}: range peak within {worst_bin:.3f} bin of 2 S R / c")


def check_interference(scene, chirps, segments, report):
    fs = scene.adc_rate_hz
    by_index = {chirp["index"]: chirp for chirp in chirps}
    background = sum((cf.FULL_SCALE * 10.0 ** (t.amplitude_dbfs / 20.0)) ** 2 for t in scene.targets)
    if scene.noise_dbfs is not None:
        background += cf.FULL_SCALE ** 2 * 10.0 ** (scene.noise_dbfs / 10.0)
    for number, sweep in enumerate(scene.interferers):
        amplitude = cf.FULL_SCALE * 10.0 ** (sweep.amplitude_dbfs / 20.0)
        half_width = (sweep.cutoff_hz - sweep.transition_hz) / abs(sweep.relative_slope_hz_per_s) * fs
        for index in sweep.chirps:
            chirp = by_index.get(index)
            if chirp is None:
                continue
            centre = chirp["ramp"] + int(round(sweep.crossing_cycle))
            first = max(chirp["ramp"], centre - int(half_width) + 1)
            last = min(chirp["ramp"] + chirp["ramp_len"], centre + int(half_width))
            if last - first < 4:
                continue
            samples = cf.window_samples(segments, first, last - first)
            power = np.mean(np.abs(samples) ** 2, axis=0)
            hit = np.array([(sweep.lane_mask >> lane) & 1 for lane in range(cf.LANES)], dtype=bool)
            if hit.any():
                ratio = 10.0 * np.log10(np.min(power[hit]) / amplitude ** 2)
                report(ratio > -1.0, f"interferer {number} chirp {index}: weakest hit lane {ratio:+.2f} dB")
            if (~hit).any():
                excess = np.max(power[~hit]) - 1.5 * background
                ratio = 10.0 * np.log10(max(excess, 1e-30) / amplitude ** 2)
                report(ratio < -13.0, f"interferer {number} chirp {index}: spared lanes {ratio:+.2f} dB above targets and noise")


def check_tone(scene, segments, report):
    frequency, level = scene.tone
    fs = scene.adc_rate_hz
    amplitude = cf.FULL_SCALE * 10.0 ** (level / 20.0)
    for start, samples in segments:
        cycles = start + np.arange(len(samples))
        probe = np.exp(-1j * TWO_PI * frequency * cycles / fs)
        for lane in range(cf.LANES):
            value = np.mean(samples[:, lane] * probe)
            error = samples[:, lane] - value * np.conj(probe)
            snr = 10.0 * np.log10(abs(value) ** 2 / np.mean(np.abs(error) ** 2))
            level_db = 20.0 * np.log10(abs(value) / amplitude)
            report(abs(level_db) < 0.05, f"tone lane {lane} at {start}: level {level_db:+.4f} dB")
            floor = 60.0 if scene.noise_dbfs is None else -scene.noise_dbfs + level - 3.0
            report(snr > floor, f"tone lane {lane} at {start}: SNR {snr:.1f} dB, floor {floor:.1f} dB")


def check_noise(scene, segments, report):
    expected = cf.FULL_SCALE ** 2 * 10.0 ** (scene.noise_dbfs / 10.0)
    power = np.mean([np.mean(np.abs(samples) ** 2) for _, samples in segments])
    error = 10.0 * np.log10(power / expected)
    report(abs(error) < 0.3, f"noise power {error:+.3f} dB against the scene")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scene", required=True)
    parser.add_argument("--samples", required=True)
    parser.add_argument("--schedule")
    parser.add_argument("--slope", type=float)
    parser.add_argument("--adc-rate", type=float)
    parser.add_argument("--verbose", action="store_true")
    options = parser.parse_args()

    scene = cf.read_scene(options.scene)
    if options.slope is not None:
        scene.slope_hz_per_s = options.slope
    if options.adc_rate is not None:
        scene.adc_rate_hz = options.adc_rate
    segments = cf.read_segments(options.samples)
    failures = []
    checks = [0]

    def report(ok, text):
        checks[0] += 1
        if not ok:
            failures.append(text)
        if options.verbose or not ok:
            print(("PASS " if ok else "FAIL ") + text)

    if scene.tone is not None:
        check_tone(scene, segments, report)
    else:
        chirps = cf.read_schedule(options.schedule) if options.schedule else []
        if scene.targets:
            if not chirps:
                report(False, "a scene with targets needs its schedule")
            else:
                check_targets(scene, chirps, segments, report)
        check_interference(scene, chirps, segments, report)
        if scene.noise_dbfs is not None and not scene.targets and not scene.interferers:
            check_noise(scene, segments, report)
    if checks[0] == 0:
        report(False, "nothing to check in this scene")
    print(f"check_scene: {checks[0] - len(failures)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
