#!/usr/bin/env python3
import argparse
import math
import struct
import sys

import numpy as np

import ctg_files as cf

CHANNELS = 192
VECTORS = 512
BANK = 49152

# STEERING GRID
# Our test grid, not a requirement: AZ_COUNT directions spread evenly over
# u_x = cos(el) sin(az) from -0.75 to 0.75 and EL_COUNT over u_z = sin(el)
# from -0.5 to 0.5, each at the centre of its cell. Vector a = el AZ + az.
AZ_SPAN = 1.5
EL_SPAN = 1.0


def grid_u(az_count, el_count):
    ux = (np.arange(az_count) + 0.5) * AZ_SPAN / az_count - AZ_SPAN / 2
    uz = (np.arange(el_count) + 0.5) * EL_SPAN / el_count - EL_SPAN / 2
    return ux, uz


def direction_deg(ux, uz):
    """Azimuth and elevation in degrees of a direction (u_x, u_z)."""
    el = math.asin(uz)
    return math.degrees(math.asin(ux / math.cos(el))), math.degrees(el)


def nearest_vector(az_deg, el_deg, az_count, el_count):
    el = math.radians(el_deg)
    ux, uz = math.cos(el) * math.sin(math.radians(az_deg)), math.sin(el)
    grid_x, grid_z = grid_u(az_count, el_count)
    return int(np.argmin(np.abs(grid_x - ux))), int(np.argmin(np.abs(grid_z - uz)))


def virtual_positions(slot_transmitters):
    """Positions in wavelengths of channels v = 16 t + r, one transmitter per slot."""
    positions = []
    for m in slot_transmitters:
        for lane in range(cf.LANES):
            positions.append(cf.transmitter_position(m) + cf.receiver_position(lane))
    return np.array(positions)


def steering_words(az_count, el_count, slot_transmitters, amplitude=32767):
    """Tables 5 and 6 as one array: W = exp(+2 pi j p . u) on 15 fraction bits.

    The scene delays the IF phase of the element at p by 2 pi p . u, so the
    conjugate phase adds the channels of a target at u in phase."""
    words = np.zeros(2 * BANK, dtype=np.int64)
    positions = virtual_positions(slot_transmitters)
    grid_x, grid_z = grid_u(az_count, el_count)
    for el in range(el_count):
        for az in range(az_count):
            phase = 2 * np.pi * (positions[:, 0] * grid_x[az] + positions[:, 1] * grid_z[el])
            i = np.floor(amplitude * np.cos(phase) + 0.5).astype(np.int64)
            q = np.floor(amplitude * np.sin(phase) + 0.5).astype(np.int64)
            a = el * az_count + az
            words[a * CHANNELS:a * CHANNELS + len(positions)] = (i & 0xFFFF) | ((q & 0xFFFF) << 16)
    return words


def tdm_steps(slots, chirps):
    return [int(math.floor(65536 * t / (chirps * slots) + 0.5)) & 0xFFFF for t in range(slots)]


def angle_tables(az_count, el_count, slot_transmitters, chirps, calibration=None, steps=None):
    """Table lines 4 to 7 for a config file, as {table: [(index, value)]}."""
    slots = len(slot_transmitters)
    if calibration is None:
        calibration = [16384] * CHANNELS
    words = steering_words(az_count, el_count, slot_transmitters)
    tables = {4: list(enumerate(calibration))}
    tables[5] = [(n, int(w)) for n, w in enumerate(words[:BANK]) if w]
    tables[6] = [(n, int(w)) for n, w in enumerate(words[BANK:]) if w]
    tables[7] = list(enumerate(steps if steps is not None else tdm_steps(slots, chirps)))
    return tables


def write_config(path, registers, tables):
    """Config file of reg lines and table lines, a table given as values or (index, value) pairs."""
    with open(path, "w") as handle:
        for address, value in registers.items():
            handle.write(f"reg 0x{address:03x} 0x{value:08x}\n")
        for table, values in tables.items():
            for n, value in enumerate(values):
                index, value = value if isinstance(value, tuple) else (n, value)
                handle.write(f"table {table} {index} {value}\n")


# ARITHMETIC, written from the specification

def halves(words):
    i = (words & 0xFFFF).astype(np.int64)
    q = ((words >> 16) & 0xFFFF).astype(np.int64)
    return np.where(i >= 32768, i - 65536, i), np.where(q >= 32768, q - 65536, q)


def rnd(values, shift):
    return values if shift == 0 else (values + (1 << (shift - 1))) >> shift


def sat16(values):
    return np.clip(values, -32768, 32767)


QUARTER = [int(math.floor(65536.0 * math.cos(2.0 * math.pi * n / 1024.0) + 0.5)) for n in range(257)]


def twiddle(q):
    r = q % 256
    return [(QUARTER[r], -QUARTER[256 - r]), (-QUARTER[256 - r], -QUARTER[r]),
            (-QUARTER[r], QUARTER[256 - r]), (QUARTER[256 - r], QUARTER[r])][q // 256]


def detection_samples(entry, row, doppler_bin):
    """Decoded x_v of one detection from the Doppler records of the export."""
    pair, half = row // 2, row % 2
    values = []
    for t in range(entry["slots"]):
        record = entry["records"][pair, t, doppler_bin].astype(np.int64)
        record = np.where(record >= 128, record - 256, record)
        exponent = int(entry["exponents"][pair, t, doppler_bin])
        exponent = min((exponent >> 4) if half else (exponent & 0xF), 8)
        lanes = record[32 * half:32 * half + 32].reshape(cf.LANES, 2) << exponent
        values.append(lanes)
    x = np.concatenate(values)
    return x[:, 0], x[:, 1]


class Angles:
    """Exact and float beamformer of one frame's settings."""

    def __init__(self, config, slots, chirps):
        self.slots, self.chirps = slots, chirps
        self.channels = 16 * slots
        self.az, self.el = config.az_count, config.el_count
        self.vectors = self.az * self.el
        self.shift = config.beam_shift
        self.cal_i, self.cal_q = halves(config.calibration[:self.channels])
        w_i, w_q = halves(config.steering.reshape(VECTORS, CHANNELS)[:self.vectors, :self.channels])
        self.w_i, self.w_q = w_i, w_q
        self.w = w_i + 1j * w_q
        self.steps = [int(s) for s in config.tdm_step[:slots]]

    def signed_bin(self, d):
        return d if d < self.chirps // 2 else d - self.chirps

    def exact(self, x_i, x_q, d):
        ds = self.signed_bin(d)
        c_i = sat16(rnd(x_i * self.cal_i - x_q * self.cal_q, 14))
        c_q = sat16(rnd(x_i * self.cal_q + x_q * self.cal_i, 14))
        z_i = np.zeros(self.channels, dtype=np.int64)
        z_q = np.zeros(self.channels, dtype=np.int64)
        for v in range(self.channels):
            q = ((ds * self.steps[v // 16]) % 65536) >> 6
            w_r, w_i = twiddle(q)
            z_i[v] = rnd(int(c_i[v]) * w_r - int(c_q[v]) * w_i, 16)
            z_q[v] = rnd(int(c_i[v]) * w_i + int(c_q[v]) * w_r, 16)
        z_i, z_q = sat16(z_i), sat16(z_q)
        y_i = self.w_i @ z_i - self.w_q @ z_q
        y_q = self.w_i @ z_q + self.w_q @ z_i
        u_i, u_q = sat16(rnd(y_i, self.shift)), sat16(rnd(y_q, self.shift))
        power = u_i * u_i + u_q * u_q
        return {"c": c_i + 1j * c_q, "c_int": (c_i, c_q), "z_int": (z_i, z_q), "u": (u_i, u_q), "power": power}

    def float(self, x_i, x_q, d):
        ds = self.signed_bin(d)
        x = x_i + 1j * x_q
        c = x * (self.cal_i + 1j * self.cal_q) / 2.0 ** 14
        turns = np.repeat([ds * s / 65536.0 for s in self.steps], 16)
        z = c * np.exp(-2j * np.pi * turns)
        y = (self.w @ z) / 2.0 ** self.shift
        return c, z, y

    def record(self, power):
        peak = int(np.argmax(power))  # first of the largest
        az, el = peak % self.az, peak // self.az

        def at(a, e):
            return 0 if not (0 <= a < self.az and 0 <= e < self.el) else int(power[e * self.az + a]) >> 8

        fields = struct.pack("<HHI", az, el, int(power[peak]))
        for value in (at(az - 1, el), at(az + 1, el), at(az, el - 1), at(az, el + 1)):
            fields += struct.pack("<I", value)[:3]
        return peak, fields


def check_frame(config, entry, checker, options, expected_cells):
    where = f"frame {entry['frame']}"
    rows, bins, slots = entry["rows"], entry["bins"], entry["slots"]
    if not config.aoa_enable:
        zero = all(record[12:] == bytes(20) for record in entry["list"])
        checker.expect(zero, f"{where}: angle fields not zero with AOA_CTRL.ENABLE clear")
        return
    angles = Angles(config, slots, bins)
    worst_margin = math.inf
    saturated = 0
    seen = {}
    for n, record in enumerate(entry["list"]):
        range_bin, d = struct.unpack_from("<HH", record)
        row = range_bin - config.first_bin
        checker.expect(0 <= row < rows and d < bins, f"{where}: record {n} outside the map")
        if not (0 <= row < rows and d < bins):
            continue
        x_i, x_q = detection_samples(entry, row, d)
        exact = angles.exact(x_i, x_q, d)
        peak, fields = angles.record(exact["power"])
        checker.expect(record[12:] == fields,
                       f"{where}: record {n} ({range_bin}, {d}) angle fields {record[12:].hex()}, "
                       f"expected {fields.hex()}")
        seen[(range_bin, d)] = (peak % angles.az, peak // angles.az, int(exact["power"][peak]))

        # Float beamformer of the same decoded channels, with a bound on the
        # fixed-point error of every beam: two roundings per channel, the
        # phase truncated to 1/1,024 turn, the twiddle table, and the beam
        # rounding
        c, z, y = angles.float(x_i, x_q, d)
        c_int = np.abs(exact["c"])
        z_sat = np.any(np.abs(exact["z_int"][0]) >= 32767) or np.any(np.abs(exact["z_int"][1]) >= 32767)
        c_sat = np.any(np.abs(exact["c_int"][0]) >= 32767) or np.any(np.abs(exact["c_int"][1]) >= 32767)
        per_channel = math.sqrt(2.0) + c_int * (2.0 * math.pi / 1024.0 + 2.0 ** -16)
        bound = (np.abs(angles.w) @ per_channel) / 2.0 ** angles.shift + math.sqrt(0.5)
        u = exact["u"][0] + 1j * exact["u"][1]
        u_sat = (np.abs(exact["u"][0]) >= 32767) | (np.abs(exact["u"][1]) >= 32767)
        if z_sat or c_sat or u_sat[peak]:
            saturated += 1
            continue
        error = np.abs(u - y)
        ok = ~u_sat
        checker.expect(bool(np.all(error[ok] <= bound[ok])),
                       f"{where}: record {n}: a beam is {float(np.max(error[ok] - bound[ok])):.3f} beyond its "
                       f"error bound")
        power_f = np.abs(y) ** 2
        tolerance = (2.0 * np.abs(y) + bound) * bound
        best = int(np.argmax(power_f))
        margin = power_f[peak] - (power_f[best] - tolerance[best] - tolerance[peak])
        worst_margin = min(worst_margin, margin / max(power_f[best], 1.0))
        checker.expect(margin >= 0, f"{where}: record {n}: peak {peak} has float power {power_f[peak]:.1f}, "
                                    f"vector {best} has {power_f[best]:.1f}")
    kept = len(entry["list"])
    print(f"  {where}: {kept} records, angle fields checked exactly, float beams within their bounds, "
          f"{saturated} with saturation left to the exact check, least peak margin "
          f"{worst_margin if worst_margin != math.inf else 0:.4f} of the peak power")
    checker.expect(saturated == 0 or options.allow_saturation, f"{where}: {saturated} detections saturate")

    for cell, (az, el) in expected_cells.items():
        got = seen.get(cell)
        checker.expect(got is not None, f"{where}: no detection at range bin {cell[0]}, Doppler bin {cell[1]}")
        if got is None:
            continue
        print(f"  {where}: detection ({cell[0]}, {cell[1]}) at azimuth {got[0]}, elevation {got[1]}, "
              f"expected {az}, {el}")
        checker.expect(got[:2] == (az, el), f"{where}: detection {cell} at ({got[0]}, {got[1]}), expected ({az}, {el})")


class Checker:
    def __init__(self):
        self.failures = []
        self.checks = 0

    def expect(self, ok, text):
        self.checks += 1
        if not ok:
            self.failures.append(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config", required=True)
    parser.add_argument("--backend", required=True, help="CTGBEF01 export")
    parser.add_argument("--expect", default="", help="RANGE_BIN:DOPPLER_BIN:AZ:EL,... peaks of detections")
    parser.add_argument("--min-detections", type=int, default=1)
    parser.add_argument("--allow-saturation", action="store_true")
    options = parser.parse_args()

    config = cf.Config(options.config)
    entries = cf.read_backend(options.backend)
    expected = {}
    for text in filter(None, options.expect.split(",")):
        range_bin, doppler_bin, az, el = (int(value) for value in text.split(":"))
        expected[(range_bin, doppler_bin)] = (az, el)
    checker = Checker()
    checker.expect(len(entries) > 0, "no back-end frame in the export")
    for entry in entries:
        checker.expect(len(entry["list"]) >= options.min_detections,
                       f"frame {entry['frame']}: {len(entry['list'])} records, at least {options.min_detections} "
                       f"expected")
        check_frame(config, entry, checker, options, expected)
    for text in checker.failures[:20]:
        print("FAIL " + text)
    failed = 1 if checker.failures else 0
    print(f"check_angle: {1 - failed} passed, {failed} failed ({checker.checks} checks)")
    return failed


if __name__ == "__main__":
    sys.exit(main())
