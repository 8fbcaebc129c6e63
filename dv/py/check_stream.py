#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import ctg_files as cf


def read_frames(path):
    frames = {}
    with open(path) as handle:
        for text in handle:
            words = text.split()
            if words and words[0] == "frame":
                fields = {key: int(value) for key, value in zip(words[2::2], words[3::2])}
                frames[int(words[1])] = fields
    return frames


def reference_bins(config, samples):
    """Float64 DFT of the range FFT input, selected bins on the cube scale [bin][lane]."""
    points = config.fft_size
    weights = np.minimum(config.window[:points], 32768)
    re = samples.real.astype(np.int64)
    im = samples.imag.astype(np.int64)
    if config.window_en:
        re = np.floor_divide(re * weights[:, None] + 16384, 32768)
        im = np.floor_divide(im * weights[:, None] + 16384, 32768)
    spectrum = np.fft.fft(re.astype(np.float64) + 1j * im.astype(np.float64), axis=0)
    selected = spectrum[config.first_bin:config.first_bin + config.bin_count]
    return selected / 2.0 ** config.range_shift, np.max(np.abs(spectrum))


def decode(record, exponents):
    values = np.frombuffer(record, dtype=np.int8).astype(np.int64).reshape(2, 16, 2)
    result = []
    for half, exponent in ((0, exponents & 0xF), (1, exponents >> 4)):
        result.append((values[half, :, 0] + 1j * values[half, :, 1], exponent))
    return result


class Checker:
    def __init__(self):
        self.failures = []
        self.checks = 0

    def expect(self, ok, text):
        self.checks += 1
        if not ok:
            self.failures.append(text)

    def records(self, config, chirp, samples, records):
        """records: list of (64 bytes, exponent byte) in pair order."""
        reference, peak = reference_bins(config, samples)
        fft_step = max(1.0, peak / 2.0 ** 17) / 2.0 ** config.range_shift
        for pair, (record, exponents) in enumerate(records):
            for half, (mantissas, exponent) in enumerate(decode(record, exponents)):
                where = f"chirp {chirp} pair {pair} bin {2 * pair + half}"
                self.expect(exponent <= 8, f"{where}: exponent {exponent} above 8")
                parts = np.concatenate([mantissas.real, mantissas.imag])
                if exponent > 0:
                    self.expect(np.max(np.abs(parts)) >= 63, f"{where}: exponent {exponent} not the smallest")
                value = mantissas * 2.0 ** exponent
                expected = reference[2 * pair + half]
                expected = np.clip(expected.real, -32768, 32767) + 1j * np.clip(expected.imag, -32768, 32767)
                rounding = 2.0 ** exponent if exponent == 8 else 2.0 ** (exponent - 1) if exponent else 0.0
                tolerance = rounding + 1.0 + 4.0 * fft_step
                error = max(np.max(np.abs(value.real - expected.real)), np.max(np.abs(value.imag - expected.imag)))
                self.expect(error <= tolerance, f"{where}: off the float64 DFT by {error:.1f}, tolerance {tolerance:.1f}")


def check_packets(config, chirps, schedule, frames, path, options, checker):
    packets = cf.read_packets(path)
    pairs = config.bin_count // 2
    per_chirp = -(-pairs // config.packet_pairs)
    checker.expect(len(packets) == per_chirp * len(chirps),
                   f"{len(packets)} packets, expected {per_chirp} for each of {len(chirps)} chirps")
    cursor = 0
    for header, samples in chirps:
        event = schedule[(header["frame"], header["chirp"])]
        frame = frames[header["frame"]]
        count = config.num_slots * config.chirps_per_slot
        records = []
        for index in range(per_chirp):
            if cursor >= len(packets):
                return
            packet = packets[cursor]
            cursor += 1
            first = index * config.packet_pairs
            size = min(config.packet_pairs, pairs - first)
            where = f"chirp {header['chirp']} of frame {header['frame']}, packet {index}"
            body = 48 + 16 * (-(-size // 16))
            if len(packet) != body + 64 * size:
                checker.expect(False, f"{where}: {len(packet)} bytes, expected {body + 64 * size}")
                continue
            flags = (0x04 if index == 0 else 0) | (0x08 if index == per_chirp - 1 else 0)
            flags |= (0x10 if header["chirp"] == 0 else 0) | (0x20 if header["chirp"] == count - 1 else 0)
            flags |= 0x40 if frame["overrun"] else 0
            flags |= 0x02 if event["index"] in options.ifm_hit else 0
            fields = [
                ("destination", packet[0:6], config.mac_dst.to_bytes(6, "big")),
                ("source", packet[6:12], config.mac_src.to_bytes(6, "big")),
                ("EtherType", packet[12:14], config.ethertype.to_bytes(2, "big")),
                ("version", packet[14:15], b"\x01"),
                ("flags", packet[15:16], bytes([flags])),
                ("frame", packet[16:20], header["frame"].to_bytes(4, "big")),
                ("loop", packet[20:22], event["loop"].to_bytes(2, "big")),
                ("slot", packet[22:23], bytes([event["slot"]])),
                ("profile", packet[23:24], bytes([event["profile"]])),
                ("timestamp", packet[24:32], event["timestamp"].to_bytes(8, "big")),
                ("first bin", packet[32:34], (config.first_bin + 2 * first).to_bytes(2, "big")),
                ("bins", packet[34:36], (2 * size).to_bytes(2, "big")),
                ("generation", packet[36:37], bytes([frame["generation"]])),
                ("index", packet[37:38], bytes([index])),
                ("bin count", packet[38:40], config.bin_count.to_bytes(2, "big")),
                ("reserved", packet[40:48], bytes(8)),
                ("padding", packet[48 + size:body], bytes(body - 48 - size)),
            ]
            for name, actual, expected in fields:
                checker.expect(actual == expected, f"{where}: {name} {actual.hex()} expected {expected.hex()}")
            for r in range(size):
                records.append((packet[body + 64 * r:body + 64 * (r + 1)], packet[48 + r]))
        checker.records(config, f"{header['chirp']} of frame {header['frame']}", samples, records)


def check_cube(config, chirps, schedule, path, checker):
    writes = cf.read_cube_writes(path)
    slots, loops = config.num_slots, config.chirps_per_slot
    pairs = config.bin_count // 2
    mantissa, exponent = {}, {}
    for address, data in writes:
        if len(data) == 64:
            table, size = mantissa, 64
        elif len(data) == 1:
            table, size = exponent, 1
        else:
            checker.expect(False, f"write of {len(data)} bytes at {address:#x}")
            continue
        checker.expect(address not in table, f"address {address:#x} written twice")
        checker.expect(address % size == 0, f"address {address:#x} not aligned to {size}")
        table[address] = data
    for header, samples in chirps:
        event = schedule[(header["frame"], header["chirp"])]
        buffer = header["frame"] & 1
        records = []
        for pair in range(pairs):
            index = (pair * slots + event["slot"]) * loops + event["loop"]
            record = mantissa.pop(config.cube_base(buffer, False) + 64 * index, None)
            byte = exponent.pop(config.cube_base(buffer, True) + index, None)
            if record is None or byte is None:
                checker.expect(False, f"chirp {header['chirp']} pair {pair}: record or exponent not written")
                continue
            records.append((record, byte[0]))
        checker.records(config, f"{header['chirp']} of frame {header['frame']}", samples, records)
    checker.expect(not mantissa and not exponent,
                   f"{len(mantissa)} records and {len(exponent)} exponents written outside the frames' chirps")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config", required=True)
    parser.add_argument("--schedule", required=True)
    parser.add_argument("--blanked", required=True, help="CTGFIN01 export, the range FFT input")
    parser.add_argument("--packets")
    parser.add_argument("--cube")
    parser.add_argument("--ifm-hit", type=lambda text: [int(c) for c in text.split(",") if c], default=[],
                        help="running chirp numbers whose packets carry IFM_HIT")
    options = parser.parse_args()

    config = cf.Config(options.config)
    schedule = {(c["frame"], c["number"]): c for c in cf.read_schedule(options.schedule)}
    frames = read_frames(options.schedule)
    chirps = cf.read_chirp_samples(options.blanked)
    checker = Checker()
    if options.packets:
        check_packets(config, chirps, schedule, frames, options.packets, options, checker)
    if options.cube:
        check_cube(config, chirps, schedule, options.cube, checker)
    if checker.checks == 0:
        checker.expect(False, "nothing checked: give --packets or --cube")
    for text in checker.failures[:20]:
        print("FAIL " + text)
    print(f"check_stream: {checker.checks - len(checker.failures)} passed, {len(checker.failures)} failed")
    return 1 if checker.failures else 0


if __name__ == "__main__":
    sys.exit(main())
