#!/usr/bin/env python3
import argparse
import struct
import sys

import numpy as np

import ctg_files as cf

MAP_MAX = (1 << 24) - 1
CORE_SQNR_DB = 70.0  # least FFT-core SQNR at any size, see the error budget below


def read_frames(path):
    frames = {}
    with open(path) as handle:
        for text in handle:
            words = text.split()
            if words and words[0] == "frame":
                frames[int(words[1])] = {key: int(value) for key, value in zip(words[2::2], words[3::2])}
    return frames


class Checker:
    def __init__(self):
        self.failures = []
        self.checks = 0

    def expect(self, ok, text):
        self.checks += 1
        if not ok:
            self.failures.append(text)


# RANGE CUBE FROM THE CUBE WRITES

def range_cube(config, writes, buffer, checker):
    """Decoded range cube u[p][t][k][b][r] of one buffer."""
    memory = {}
    counts = {}
    for address, data in writes:
        for offset, value in enumerate(data):
            memory[address + offset] = value
            counts[address + offset] = counts.get(address + offset, 0) + 1
    pairs, slots, loops = config.bin_count // 2, config.num_slots, config.chirps_per_slot
    mant, exp = config.cube_base(buffer, False), config.cube_base(buffer, True)
    u = np.zeros((pairs, slots, loops, 2, cf.LANES), dtype=complex)
    twice = 0
    for p in range(pairs):
        for t in range(slots):
            for k in range(loops):
                index = (p * slots + t) * loops + k
                record = bytes(memory.get(mant + 64 * index + n, 0) for n in range(64))
                exponents = memory.get(exp + index)
                if exponents is None or any(mant + 64 * index + n not in memory for n in range(64)):
                    checker.expect(False, f"record ({p}, {t}, {k}) of buffer {buffer} never written")
                    continue
                twice += counts[exp + index] != 1
                values = np.frombuffer(record, dtype=np.int8).astype(np.int64).reshape(2, cf.LANES, 2)
                for b, e in ((0, exponents & 0xF), (1, exponents >> 4)):
                    scale = 1 << min(e, 8)
                    u[p, t, k, b] = (values[b, :, 0] + 1j * values[b, :, 1]) * scale
    checker.expect(twice == 0, f"{twice} exponent bytes written more than once, one frame per buffer expected")
    return u


# BLOCK FLOATING POINT, written from the format

def bfp_encode(values):
    """values: 16 complex integers, one group. Returns (32 bytes, exponent)."""
    parts = np.stack([values.real, values.imag], axis=1).astype(np.int64).reshape(-1)
    exponent = 8
    for e in range(9):
        rounded = parts if e == 0 else (parts + (1 << (e - 1))) >> e
        if rounded.min() >= -128 and rounded.max() <= 127:
            exponent = e
            break
    rounded = parts if exponent == 0 else (parts + (1 << (exponent - 1))) >> exponent
    mantissas = np.clip(rounded, -128, 127).astype(np.int8)
    return mantissas.tobytes(), exponent


# CFAR, written from the arithmetic of the specification

def cfar_list(config, power):
    rows, bins = power.shape
    p = [[int(v) for v in row] for row in power]
    weight_lag = [int(w) for w in config.cfar_weight[:16]]
    weight_lead = [int(w) for w in config.cfar_weight[16:32]]
    gr, tr, gd, td = config.range_guard, config.range_train, config.doppler_guard, config.doppler_train

    def combine(mode, lead, lag):
        return lead + lag if mode == 1 else max(lead, lag) if mode == 2 else min(lead, lag)

    found = []
    for i in range(rows - 1, -1, -1):
        for d in range(bins):
            cut = p[i][d]
            passed = True
            flags = 0
            range_estimate = doppler_estimate = 0
            if config.range_mode:
                lead_off = i + gr + tr > rows - 1
                lag_off = i - gr - tr < 0
                lead = 0 if lead_off else sum(weight_lead[j - 1] * p[i + gr + j][d] for j in range(1, tr + 1)) >> 16
                lag = 0 if lag_off else sum(weight_lag[j - 1] * p[i - gr - j][d] for j in range(1, tr + 1)) >> 16
                if lead_off:
                    lead = lag
                if lag_off:
                    lag = lead
                flags = (1 if lead_off else 0) | (2 if lag_off else 0)
                range_estimate = combine(config.range_mode, lead, lag)
                passed = passed and cut * 256 > range_estimate * config.range_scale
            if config.doppler_mode:
                ahead = [p[i][(d + gd + j) % bins] for j in range(1, td + 1)]
                behind = [p[i][(d - gd - j) % bins] for j in range(1, td + 1)]
                if config.doppler_mode == 4:
                    doppler_estimate = sorted(ahead + behind)[config.os_rank - 1]
                else:
                    doppler_estimate = combine(config.doppler_mode, sum(ahead), sum(behind))
                passed = passed and cut * 256 > doppler_estimate * config.doppler_scale
            if not passed:
                continue

            # 3 x 3 local maximum, ties broken by scan order
            peak = True
            for r in (i - 1, i, i + 1):
                if not 0 <= r < rows:
                    continue
                for b in ((d - 1) % bins, d, (d + 1) % bins):
                    if r == i and b == d:
                        continue
                    earlier = r > i or (r == i and b < d)
                    if (p[r][b] >= cut) if earlier else (p[r][b] > cut):
                        peak = False
            if not peak:
                continue
            estimate = doppler_estimate if config.doppler_mode else range_estimate if config.range_mode else 0
            found.append(struct.pack("<HHI", config.first_bin + i, d, cut)[:7] + bytes([flags])
                         + struct.pack("<I", estimate) + bytes(20))
    return found


def check_frame(config, frames, writes, entry, checker, options):
    where = f"frame {entry['frame']}"
    rows, bins, slots = entry["rows"], entry["bins"], entry["slots"]
    pairs = rows // 2
    checker.expect((rows, bins, slots) == (config.bin_count, config.chirps_per_slot, config.num_slots),
                   f"{where}: sizes differ from the configuration")
    u = range_cube(config, writes, entry["buffer"], checker)
    z = entry["z"]
    z_int = entry["z_int"]

    # Float Doppler spectra of the decoded channels
    shift = config.doppler_shift
    weights = np.ones(bins)
    if config.doppler_window_en:
        weights = np.minimum(config.doppler_window[:bins], 32768) / 32768.0
    spectra = np.fft.fft(u * weights[None, None, :, None, None], axis=2) / 2.0 ** shift

    # Error budget per channel of Nc bins: rounding of z to integers (1/6 per
    # complex value), rounding of the windowed input (Nc / 6 after the
    # transform, scaled by 4^-D), and the core's own error, at most
    # CORE_SQNR_DB below the channel's energy. The measured error must stay
    # within twice (3 dB over) that budget.
    saturated = int(np.count_nonzero((np.abs(z_int) >= 32767)))
    checker.expect(saturated == 0 or options.allow_saturation, f"{where}: {saturated} saturated Doppler values")
    channel_energy = np.sum(np.abs(spectra) ** 2, axis=2)
    per_value = 1.0 / 6.0 + (bins / 6.0 / 4.0 ** shift if config.doppler_window_en else 0.0)
    budget = bins * per_value + channel_energy * 10.0 ** (-CORE_SQNR_DB / 10.0)
    error = np.abs(z - spectra) ** 2
    measured = float(np.sum(error))
    signal = float(np.sum(channel_energy))
    allowed = 2.0 * float(np.sum(budget))
    snr = 10.0 * np.log10(signal / measured) if measured > 0 else np.inf
    bound = 10.0 * np.log10(signal / allowed)
    print(f"  {where}: Doppler spectra against float64: SNR {snr:.2f} dB, bound {bound:.2f} dB, "
          f"{pairs * slots * 32} channels")
    checker.expect(measured <= allowed, f"{where}: Doppler SNR {snr:.2f} dB below the bound {bound:.2f} dB")

    # Write-back records: the BFP encoding of z, checked exactly
    mismatched = 0
    for p in range(pairs):
        for t in range(slots):
            for d in range(bins):
                even, e0 = bfp_encode(z[p, t, d, 0])
                odd, e1 = bfp_encode(z[p, t, d, 1])
                record = bytes(entry["records"][p, t, d])
                if record != even + odd or int(entry["exponents"][p, t, d]) != e0 | (e1 << 4):
                    mismatched += 1
    checker.expect(mismatched == 0, f"{where}: {mismatched} Doppler records differ from the BFP encoding of z")

    # Map: exact from the model's z, then against the float map
    exact = np.sum(z_int[..., 0] ** 2 + z_int[..., 1] ** 2, axis=(1, 4))  # [p][d][b]
    exact = np.transpose(exact, (0, 2, 1)).reshape(rows, bins)
    checker.expect(np.array_equal(exact.astype(np.uint64), entry["sums"]), f"{where}: A differs from the sum of z^2")
    words = np.minimum(exact >> config.nci_shift, MAP_MAX)
    checker.expect(np.array_equal(words.astype(np.uint32), entry["map"]), f"{where}: P differs from A >> NCI_SHIFT")
    float_sums = np.transpose(np.sum(np.abs(spectra) ** 2, axis=(1, 4)), (0, 2, 1)).reshape(rows, bins)

    # Channel c adds 2 Re(Z* e) + |e|^2 to A - A_f, with a deviation of
    # |Z| (2 s)^1/2 for an error of variance s per value. The roundings are
    # the same function of every channel's input, so channels with nearly
    # equal inputs carry nearly equal errors, and the deviations can add in
    # full. The mean of the |e|^2 terms, the sum of s, adds on top.
    def cells(values):
        return np.transpose(np.sum(values, axis=(1, 4)), (0, 2, 1)).reshape(rows, bins)

    variance = np.broadcast_to((budget / bins)[:, :, None, :, :], spectra.shape)  # per value [p][t][d][b][r]
    deviation = np.abs(spectra) * np.sqrt(2.0 * variance)
    bias = cells(variance) ** 2
    predicted = cells(deviation) ** 2 + bias
    independent = cells(deviation ** 2) + bias
    map_error = float(np.sum((exact - float_sums) ** 2))
    map_signal = float(np.sum(float_sums ** 2))
    map_snr = 10.0 * np.log10(map_signal / map_error) if map_error > 0 else np.inf
    map_bound = 10.0 * np.log10(map_signal / (4.0 * float(np.sum(predicted))))
    independent_bound = 10.0 * np.log10(map_signal / (4.0 * float(np.sum(independent))))
    print(f"  {where}: RD map against float64: SNR {map_snr:.3f} dB, bound {map_bound:.3f} dB "
          f"({independent_bound:.3f} dB for errors independent across channels)")
    checker.expect(map_snr >= map_bound, f"{where}: map SNR {map_snr:.2f} dB below the bound {map_bound:.2f} dB")

    # CFAR, local maximum and list, exactly
    found = cfar_list(config, entry["map"])
    depth = config.list_depth
    kept = found[-depth:] if len(found) > depth else found
    overwritten = len(found) - len(kept)
    checker.expect(entry["found"] == len(found), f"{where}: model found {entry['found']}, expected {len(found)}")
    checker.expect(entry["overwritten"] == overwritten,
                   f"{where}: model overwrote {entry['overwritten']}, expected {overwritten}")
    checker.expect(len(entry["list"]) == len(kept), f"{where}: model kept {len(entry['list'])}, expected {len(kept)}")
    for n, (seen, expected) in enumerate(zip(entry["list"], kept)):
        checker.expect(seen == expected, f"{where}: record {n} is {seen.hex()}, expected {expected.hex()}")
    print(f"  {where}: {len(found)} detections, {len(kept)} kept, {overwritten} overwritten")
    checker.expect(len(found) >= options.min_detections,
                   f"{where}: {len(found)} detections, the scene needs at least {options.min_detections}")
    if options.expect_detections is not None:
        checker.expect(len(found) == options.expect_detections,
                       f"{where}: {len(found)} detections, the scene expects {options.expect_detections}")

    for text in filter(None, options.expect_cells.split(",")):
        range_bin, doppler_bin = (int(value) for value in text.split(":"))
        seen = any(struct.unpack_from("<HH", record) == (range_bin, doppler_bin) for record in found)
        checker.expect(seen, f"{where}: no detection at range bin {range_bin}, Doppler bin {doppler_bin}")
        print(f"  {where}: detection at range bin {range_bin}, Doppler bin {doppler_bin}: {'yes' if seen else 'no'}")

    # List header
    facts = frames.get(entry["frame"])
    if facts is None:
        checker.expect(False, f"{where}: not in the schedule")
        return
    status = (2 if options.chirp_overrun else 0) | (4 if facts["overrun"] else 0) | (8 if overwritten else 0)
    header = struct.pack("<IQHBBIHHBB", entry["frame"], facts["timestamp"], len(kept), facts["generation"], status,
                         overwritten, config.first_bin, config.bin_count, config.num_slots, config.log2_chirps)
    header += bytes(32 - len(header))
    checker.expect(entry["header"] == header, f"{where}: header {entry['header'].hex()}, expected {header.hex()}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config", required=True)
    parser.add_argument("--schedule", required=True)
    parser.add_argument("--cube", required=True, help="CTGCUB01 export, the range cube writes")
    parser.add_argument("--backend", required=True, help="CTGBEF01 export")
    parser.add_argument("--expect-detections", type=int)
    parser.add_argument("--min-detections", type=int, default=0)
    parser.add_argument("--expect-cells", default="", help="RANGE_BIN:DOPPLER_BIN,... each to be detected")
    parser.add_argument("--allow-saturation", action="store_true")
    parser.add_argument("--chirp-overrun", action="store_true")
    options = parser.parse_args()

    config = cf.Config(options.config)
    frames = read_frames(options.schedule)
    writes = cf.read_cube_writes(options.cube)
    entries = cf.read_backend(options.backend)
    checker = Checker()
    checker.expect(len(entries) > 0, "no back-end frame in the export")
    for entry in entries:
        check_frame(config, frames, writes, entry, checker, options)
    for text in checker.failures[:20]:
        print("FAIL " + text)
    failed = 1 if checker.failures else 0
    print(f"check_backend: {1 - failed} passed, {failed} failed ({checker.checks} checks)")
    return failed


if __name__ == "__main__":
    sys.exit(main())
