#!/usr/bin/env python3
import argparse
import sys

import ctg_files as cf


def dither(seed, frame):
    state = (seed ^ frame) & 0xFFFF
    if state == 0:
        state = 0xACE1
    for _ in range(16):
        lsb = state & 1
        state >>= 1
        if lsb:
            state ^= 0xB400
    return state & 0xFF


def phase_codes(config, slot):
    base = 0x160 + 16 * slot
    codes = [(config.registers[base + 4] >> (6 * x)) & 63 for x in range(5)]
    codes += [(config.registers[base + 8] >> (6 * x)) & 63 for x in range(5)]
    codes += [(config.registers[base + 12] >> (6 * x)) & 63 for x in range(2)]
    return codes


def expected_frame(config, number, start, overrun, generation, time_zero):
    """Frame line and chirp lines of one frame as dictionaries."""
    slots = config.num_slots
    chirps_per_frame = slots * config.chirps_per_slot
    window_len = config.fft_size * config.decimation
    slave = config.field(0x10C, 1, 1)
    d = dither(config.field(0x10C, 31, 16), number) if config.field(0x10C, 0, 0) else 0
    chirps = []
    chirp_start = start
    for c in range(chirps_per_frame):
        t = c % slots
        profile = config.field(0x160 + 16 * t, 17, 16)
        idle, ramp_len, adc_start, tx_lead = (config.field(0x120 + 16 * profile + 4 * k, 15, 0) for k in range(4))
        ramp = chirp_start + idle + d
        chirps.append({"frame": number, "loop": c // slots, "slot": t, "profile": profile, "start": chirp_start,
                       "tx_on": ramp - tx_lead, "ramp": ramp, "ramp_len": ramp_len, "window": ramp + adc_start,
                       "window_len": window_len, "end": ramp + ramp_len, "tx_en": config.field(0x160 + 16 * t, 11, 0),
                       "phase": phase_codes(config, t), "timestamp": time_zero + 20 * ramp, "number": c})
        chirp_start = ramp + ramp_len
    programmed = start + config.registers[0x104]
    next_overrun = not slave and chirp_start > programmed
    frame = {"start": start, "first_ramp": chirps[0]["ramp"], "dither": d, "overrun": int(overrun and not slave),
             "sync_out": config.field(0x10C, 2, 2), "timestamp": chirps[0]["timestamp"], "generation": generation,
             "last_end": chirp_start,
             "next_start": chirp_start if slave or next_overrun else programmed}
    return frame, chirps, next_overrun


def read_schedule(path):
    frames = []
    with open(path) as handle:
        for text in handle:
            words = text.split()
            if not words:
                continue
            if words[0] == "frame":
                frames.append((int(words[1]), {k: int(v) for k, v in zip(words[2::2], words[3::2])}, []))
            elif words[0] == "chirp":
                fields = {}
                for key, value in zip(words[2::2], words[3::2]):
                    fields[key] = [int(v) for v in value.split(",")] if key == "phase" else int(value, 0)
                frames[-1][2].append(fields)
    return frames


def read_generations(path):
    generations = {}
    with open(path) as handle:
        for text in handle:
            words = text.split()
            if words and words[0] == "frame":
                generations[int(words[1])] = int(words[words.index("generation") + 1])
    return generations


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--schedule", required=True)
    parser.add_argument("--config", required=True, help="configuration of the run's first frame")
    parser.add_argument("--apply", action="append", default=[], metavar="FRAME:FILE",
                        help="configuration from frame index FRAME of the run on, as the next generation")
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--first-start", type=int, default=0)
    parser.add_argument("--first-frame", type=int, default=0)
    parser.add_argument("--generation", type=int, default=1)
    parser.add_argument("--time-zero", type=int, default=0)
    parser.add_argument("--summary", help="summary whose generations are checked too")
    parser.add_argument("--min-overruns", type=int, default=0)
    options = parser.parse_args()

    changes = sorted((int(text.split(":", 1)[0]), cf.Config(text.split(":", 1)[1])) for text in options.apply)
    configs = [(0, cf.Config(options.config))] + changes
    seen = read_schedule(options.schedule)
    failures = []
    checks = 0

    def expect(ok, text):
        nonlocal checks
        checks += 1
        if not ok:
            failures.append(text)

    expect(len(seen) == options.frames, f"{len(seen)} frames, expected {options.frames}")
    start = options.first_start
    overrun = False
    overruns = 0
    generations = {}
    for index, (number, fields, chirps) in enumerate(seen):
        current = max(k for k, (first, _) in enumerate(configs) if first <= index)
        config = configs[current][1]
        generation = (options.generation + current) & 0xFF
        generations[options.first_frame + index] = generation
        frame, expected_chirps, next_overrun = expected_frame(config, options.first_frame + index, start, overrun,
                                                              generation, options.time_zero)
        expect(number == options.first_frame + index, f"frame {index} numbered {number}")
        for key, value in frame.items():
            expect(fields.get(key) == value, f"frame {number}: {key} {fields.get(key)}, expected {value}")
        expect(len(chirps) == len(expected_chirps),
               f"frame {number}: {len(chirps)} chirps, expected {len(expected_chirps)}")
        for got, want in zip(chirps, expected_chirps):
            for key, value in want.items():
                expect(got.get(key) == value,
                       f"frame {number} chirp {want['number']}: {key} {got.get(key)}, expected {value}")
        overruns += frame["overrun"]
        start, overrun = frame["next_start"], next_overrun
    expect(overruns >= options.min_overruns, f"{overruns} delayed frames, expected at least {options.min_overruns}")
    if options.summary:
        expect(read_generations(options.summary) == generations, "summary generations differ from the schedule")

    for text in failures[:20]:
        print("FAIL " + text)
    print(f"{len(seen)} frames, {overruns} delayed by an overrun")
    print(f"check_schedule: {checks - len(failures)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
