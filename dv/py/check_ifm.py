#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import ctg_files as cf


def floor_shift(value, shift):
    return value >> shift  # Python shifts negative integers toward minus infinity


def blank_lane(config, samples, average):
    """One lane of one chirp by the datapath rule. Returns blanked I, Q, hits, new average."""
    enable = config.field(0x280, 0, 0)
    avg_shift = config.field(0x280, 7, 4)
    factor = config.field(0x280, 15, 8)
    guard = config.field(0x280, 19, 16)
    taper_len = config.field(0x280, 28, 24)
    minimum = config.field(0x284, 15, 0)
    re = [int(v) for v in samples.real]
    im = [int(v) for v in samples.imag]
    if not enable:
        return re, im, 0, average
    hits = []
    for n, (i, q) in enumerate(zip(re, im)):
        envelope = min(abs(i) + abs(q), 65535)
        threshold = max(minimum, (average * factor) >> 4)
        hit = envelope > threshold
        if hit:
            hits.append(n)
        average = average + floor_shift(envelope - average, avg_shift + (4 if hit else 0))
    if not hits:
        return re, im, 0, average
    hit_positions = np.array(hits)
    out_re, out_im = [], []
    for n, (i, q) in enumerate(zip(re, im)):
        delta = int(np.min(np.abs(hit_positions - n)))
        if delta <= guard:
            weight = 0
        elif delta <= guard + taper_len:
            weight = int(config.taper[delta - guard - 1])
        else:
            weight = 32768
        out_re.append(max(-32768, min(32767, (i * weight + 16384) >> 15)))
        out_im.append(max(-32768, min(32767, (q * weight + 16384) >> 15)))
    return out_re, out_im, len(hits), average


def read_summary(path):
    frames = {}
    with open(path) as handle:
        for text in handle:
            words = text.split()
            if words and words[0] == "frame":
                hits = [int(v) for v in words[words.index("hits") + 1].split(",")]
                flag = int(words[words.index("ifm_hit") + 1])
                frames[int(words[1])] = (hits, flag)
    return frames


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config", required=True)
    parser.add_argument("--decimated", required=True)
    parser.add_argument("--blanked", required=True)
    parser.add_argument("--summary", required=True)
    parser.add_argument("--min-hit-chirps", type=int, default=0,
                        help="chirps that must show a hit, so a scene with interference is not passed idle")
    options = parser.parse_args()

    config = cf.Config(options.config)
    decimated = cf.read_chirp_samples(options.decimated)
    blanked = cf.read_chirp_samples(options.blanked)
    summary = read_summary(options.summary)
    failures = []
    averages = [0] * cf.LANES
    counts = {}
    hit_chirps = 0
    frame_flags = {}
    for (header, before), (_, after) in zip(decimated, blanked):
        chirp_hit = False
        frame_counts = counts.setdefault(header["frame"], [0] * cf.LANES)
        for lane in range(cf.LANES):
            re, im, hits, averages[lane] = blank_lane(config, before[:, lane], averages[lane])
            frame_counts[lane] = min(65535, frame_counts[lane] + hits)
            chirp_hit = chirp_hit or hits > 0
            expected = np.array(re) + 1j * np.array(im)
            mismatch = np.nonzero(expected != after[:, lane])[0]
            if len(mismatch):
                failures.append(f"frame {header['frame']} chirp {header['chirp']} lane {lane}: "
                                f"{len(mismatch)} samples differ, first at {mismatch[0]}")
        hit_chirps += chirp_hit
        frame_flags[header["frame"]] = frame_flags.get(header["frame"], False) or chirp_hit
    if len(decimated) != len(blanked) or not decimated:
        failures.append(f"{len(decimated)} decimated chirps against {len(blanked)} blanked chirps")
    for frame, frame_counts in counts.items():
        if frame not in summary:
            failures.append(f"frame {frame} missing from the summary")
            continue
        hits, flag = summary[frame]
        if hits != frame_counts:
            failures.append(f"frame {frame}: hit counts {hits}, expected {frame_counts}")
        if flag != int(frame_flags[frame]):
            failures.append(f"frame {frame}: ifm_hit {flag}, expected {int(frame_flags[frame])}")
    if hit_chirps < options.min_hit_chirps:
        failures.append(f"{hit_chirps} chirps with a hit, expected at least {options.min_hit_chirps}")
    for text in failures[:20]:
        print("FAIL " + text)
    print(f"interference hits in {hit_chirps} of {len(decimated)} chirps")
    print(f"check_ifm: {0 if failures else 1} passed, {1 if failures else 0} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
