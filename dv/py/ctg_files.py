import struct

import numpy as np

LANES = 16
TRANSMITTERS = 12
LIGHT_SPEED = 299792458.0
FULL_SCALE = 8192.0


class Target:
    def __init__(self, fields):
        self.range_m = float(fields.pop("range_m", 0.0))
        self.velocity_mps = float(fields.pop("velocity_mps", 0.0))
        self.azimuth_deg = float(fields.pop("azimuth_deg", 0.0))
        self.elevation_deg = float(fields.pop("elevation_deg", 0.0))
        self.amplitude_dbfs = float(fields.pop("amplitude_dbfs", -20.0))
        self.phase_deg = fields.pop("phase_deg", None)


class Interferer:
    def __init__(self, fields):
        self.amplitude_dbfs = float(fields.pop("amplitude_dbfs", -10.0))
        self.relative_slope_hz_per_s = float(fields.pop("relative_slope_hz_per_s", 1e13))
        self.crossing_cycle = float(fields.pop("crossing_cycle", 0.0))
        self.cutoff_hz = float(fields.pop("cutoff_hz", 20e6))
        self.transition_hz = float(fields.pop("transition_hz", 2e6))
        self.chirps = parse_list(fields.pop("chirps", ""))
        self.lane_mask = int(fields.pop("lanes", "0xffff"), 0)


class Scene:
    def __init__(self):
        self.seed = 1
        self.carrier_hz = 77e9
        self.slope_hz_per_s = 0.0
        self.adc_rate_hz = 50e6
        self.noise_dbfs = None
        self.migration = False
        self.tone = None
        self.dc = np.zeros(LANES, dtype=complex)
        self.targets = []
        self.interferers = []

    def beat_hz(self, range_m):
        return 2.0 * self.slope_hz_per_s * range_m / LIGHT_SPEED

    def doppler_hz(self, velocity_mps):
        return 2.0 * self.carrier_hz * velocity_mps / LIGHT_SPEED


def parse_list(text):
    values = []
    for item in text.split(","):
        if not item:
            continue
        if "-" in item:
            first, last = item.split("-")
            values.extend(range(int(first), int(last) + 1))
        else:
            values.append(int(item))
    return values


def read_scene(path):
    scene = Scene()
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split("#")[0].split()
            if not words:
                continue
            keyword, rest = words[0], words[1:]
            if keyword == "dc":
                fields = dict(word.split("=", 1) for word in rest)
                lanes = int(fields.pop("lanes", "0xffff"), 0)
                offset = float(fields.pop("i", 0.0)) + 1j * float(fields.pop("q", 0.0))
                if fields:
                    raise ValueError(f"{path}:{number}: unknown field {sorted(fields)[0]}")
                for lane in range(LANES):
                    if (lanes >> lane) & 1:
                        scene.dc[lane] = offset
            elif keyword in ("target", "interferer", "tone"):
                fields = dict(word.split("=", 1) for word in rest)
                if keyword == "target":
                    scene.targets.append(Target(fields))
                elif keyword == "interferer":
                    scene.interferers.append(Interferer(fields))
                else:
                    scene.tone = (float(fields.pop("frequency_hz", 1e6)),
                                  float(fields.pop("level_dbfs", -6.0)))
                    fields.pop("random_phase", None)
                if fields:
                    raise ValueError(f"{path}:{number}: unknown field {sorted(fields)[0]}")
            elif keyword == "seed":
                scene.seed = int(rest[0], 0)
            elif keyword == "carrier_hz":
                scene.carrier_hz = float(rest[0])
            elif keyword == "slope_hz_per_s":
                scene.slope_hz_per_s = float(rest[0])
            elif keyword == "adc_rate_hz":
                scene.adc_rate_hz = float(rest[0])
            elif keyword == "noise_dbfs":
                scene.noise_dbfs = float(rest[0])
            elif keyword == "migration":
                scene.migration = rest[0] in ("on", "1", "true")
            else:
                raise ValueError(f"{path}:{number}: unknown keyword {keyword}")
    return scene


def read_schedule(path, strict=False):
    """Chirp lines of a schedule as dictionaries of integers.

    With strict set, a line that is neither a frame nor a chirp line, or
    whose fields do not pair up, raises ValueError."""
    chirps = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            words = text.split()
            if strict and words and (words[0] not in ("frame", "chirp") or len(words) % 2):
                raise ValueError(f"{path}:{number}: unparsed line: {text.strip()}")
            if not words or words[0] != "chirp":
                continue
            chirp = {"index": int(words[1])}
            for key, value in zip(words[2::2], words[3::2]):
                if key == "phase":
                    chirp[key] = [int(code) for code in value.split(",")]
                else:
                    chirp[key] = int(value, 0)
            chirps.append(chirp)
    return chirps


def read_segments(path):
    """ADC sample file: list of (start cycle, complex array [length][lane])."""
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:8] != b"CTGADC01":
        raise ValueError(f"{path}: not a sample file")
    lanes, count = struct.unpack_from("<II", data, 8)
    if lanes != LANES:
        raise ValueError(f"{path}: lane count {lanes}")
    offset = 16
    segments = []
    for _ in range(count):
        start, length, _zero = struct.unpack_from("<qII", data, offset)
        offset += 16
        raw = np.frombuffer(data, dtype="<i2", count=length * LANES * 2, offset=offset)
        offset += length * LANES * 4
        raw = raw.reshape(length, LANES, 2).astype(np.float64)
        segments.append((start, raw[:, :, 0] + 1j * raw[:, :, 1]))
    return segments


def window_samples(segments, start, length):
    """Samples [length][lane] of the ADC cycles start to start + length - 1."""
    for first, samples in segments:
        if first <= start and start + length <= first + len(samples):
            return samples[start - first:start - first + length]
    raise ValueError(f"cycles {start} to {start + length - 1} lie in no segment")


def _header(data, path, magic):
    if data[:8] != magic:
        raise ValueError(f"{path}: expected {magic.decode()}")
    return struct.unpack_from("<III", data, 8)


def read_chirp_samples(path):
    """Model export of 16-bit samples per chirp (CTGDEC01 or CTGFIN01).

    Returns a list of (header dictionary, complex array [N][lane]).
    """
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:8] not in (b"CTGDEC01", b"CTGFIN01"):
        raise ValueError(f"{path}: not a chirp sample file")
    lanes, count, points = struct.unpack_from("<III", data, 8)
    offset = 20
    chirps = []
    for _ in range(count):
        frame, chirp, loop, slot, ramp = struct.unpack_from("<IIIIq", data, offset)
        offset += 24
        raw = np.frombuffer(data, dtype="<i2", count=points * lanes * 2, offset=offset)
        offset += points * lanes * 4
        raw = raw.reshape(points, lanes, 2).astype(np.float64)
        header = {"frame": frame, "chirp": chirp, "loop": loop, "slot": slot, "ramp": ramp}
        chirps.append((header, raw[:, :, 0] + 1j * raw[:, :, 1]))
    return chirps


def read_fft_output(path):
    """Model export of range FFT outputs (CTGFFT02).

    Returns a list of (header dictionary, exponents [lane][N], complex
    mantissas [lane][N]), both in natural bin order.
    """
    with open(path, "rb") as handle:
        data = handle.read()
    lanes, count, points = _header(data, path, b"CTGFFT02")
    offset = 20
    chirps = []
    for _ in range(count):
        frame, chirp, loop, slot, ramp = struct.unpack_from("<IIIIq", data, offset)
        offset += 24
        raw = np.frombuffer(data, dtype="<i4", count=lanes * points * 3, offset=offset)
        offset += lanes * points * 12
        raw = raw.reshape(lanes, points, 3).astype(np.int64)
        header = {"frame": frame, "chirp": chirp, "loop": loop, "slot": slot, "ramp": ramp}
        mantissas = raw[:, :, 0].astype(np.float64) + 1j * raw[:, :, 1].astype(np.float64)
        chirps.append((header, raw[:, :, 2].copy(), mantissas))
    return chirps


def receiver_position(lane):
    return np.array([0.5 * (lane % 4), 0.5 * (lane // 4)])


def transmitter_position(transmitter):
    return np.array([2.0 * (transmitter % 6), 2.0 * (transmitter // 6)])


RESET_REGISTERS = {
    0x100: 0x0109060C, 0x104: 2500000, 0x108: 0, 0x10C: 0xACE10004, 0x110: 5000000,
    0x220: 0x00000A00, 0x280: 0x08024060, 0x284: 256, 0x290: 0x00000090, 0x294: 0x02000000,
    0x2A0: 0, 0x2A4: 0, 0x2A8: 0, 0x2AC: 0, 0x2B0: 0x88B5, 0x2B4: 16,
    0x2C0: 0x00000000, 0x2C4: 0, 0x2C8: 0x08000000, 0x2CC: 0, 0x2D0: 0x10000000, 0x2D4: 0,
    0x2D8: 0x18000000, 0x2DC: 0,
    0x300: 0, 0x304: 0x000A0500, 0x310: 0x00000111, 0x314: 0x00000802, 0x318: 0x00000402,
    0x31C: 0x08000800, 0x320: 1024, 0x328: 0x20000000, 0x32C: 0, 0x330: 0x20100000, 0x334: 0,
    0x340: 0x00001700, 0x344: 0x00080020,
}
for _profile in range(4):
    RESET_REGISTERS.update({0x120 + 16 * _profile: 200, 0x124 + 16 * _profile: 1025,
                            0x128 + 16 * _profile: 1, 0x12C + 16 * _profile: 10})
for _slot in range(12):
    RESET_REGISTERS.update({0x160 + 16 * _slot: 1 << _slot, 0x164 + 16 * _slot: 0,
                            0x168 + 16 * _slot: 0, 0x16C + 16 * _slot: 0})


class Config:
    """Register view of a model config file (reg and table lines)."""

    def __init__(self, path, strict=False):
        self.registers = dict(RESET_REGISTERS)
        self.window = np.full(1024, 32768, dtype=np.int64)
        self.taper = np.zeros(16, dtype=np.int64)  # reads 0 after a core reset
        self.doppler_window = np.full(256, 32768, dtype=np.int64)
        self.cfar_weight = np.zeros(32, dtype=np.int64)
        self.calibration = np.zeros(192, dtype=np.int64)
        self.steering = np.zeros(2 * 49152, dtype=np.int64)  # tables 5 and 6, vector a at 192 a + v
        self.tdm_step = np.zeros(12, dtype=np.int64)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                words = text.split("#")[0].split()
                if not words:
                    continue
                if strict and (words[0], len(words)) not in (("reg", 3), ("table", 4)):
                    raise ValueError(f"{path}:{number}: unparsed line: {text.strip()}")
                if words[0] == "reg":
                    self.registers[int(words[1], 0)] = int(words[2], 0)
                elif words[0] == "table" and int(words[1], 0) in (5, 6):
                    self.steering[(int(words[1], 0) - 5) * 49152 + int(words[2], 0)] = int(words[3], 0)
                elif words[0] == "table":
                    tables = (self.window, self.taper, self.doppler_window, self.cfar_weight, self.calibration,
                              None, None, self.tdm_step)
                    tables[int(words[1], 0)][int(words[2], 0)] = int(words[3], 0)

    def field(self, address, high, low):
        return (self.registers[address] >> low) & ((1 << (high - low + 1)) - 1)

    @property
    def num_slots(self):
        return self.field(0x100, 3, 0)

    @property
    def chirps_per_slot(self):
        return 1 << self.field(0x100, 11, 8)

    @property
    def fft_size(self):
        return 1 << self.field(0x100, 19, 16)

    @property
    def decimation(self):
        return 1 << self.field(0x100, 25, 24)

    @property
    def dc_mode(self):
        return self.field(0x220, 1, 0)

    def dc_offset(self, lane):
        """Programmed DC offset of a lane as a complex value on the 16-bit scale."""
        word = self.registers.get(0x240 + 4 * lane, 0)
        i, q = word & 0xFFFF, word >> 16
        return (i - 0x10000 if i & 0x8000 else i) + 1j * (q - 0x10000 if q & 0x8000 else q)

    @property
    def ifm_enable(self):
        return bool(self.field(0x280, 0, 0))

    @property
    def window_en(self):
        return bool(self.field(0x290, 0, 0))

    @property
    def range_shift(self):
        return self.field(0x290, 7, 4)

    @property
    def first_bin(self):
        return self.field(0x294, 9, 0)

    @property
    def bin_count(self):
        return self.field(0x294, 26, 16)

    @property
    def packet_pairs(self):
        return self.field(0x2B4, 6, 0)

    @property
    def mac_dst(self):
        return self.registers[0x2A0] | (self.field(0x2A4, 15, 0) << 32)

    @property
    def mac_src(self):
        return self.registers[0x2A8] | (self.field(0x2AC, 15, 0) << 32)

    @property
    def ethertype(self):
        return self.field(0x2B0, 15, 0)

    @property
    def log2_chirps(self):
        return self.field(0x100, 11, 8)

    @property
    def backend_enable(self):
        return bool(self.field(0x300, 0, 0))

    @property
    def doppler_window_en(self):
        return bool(self.field(0x304, 0, 0))

    @property
    def doppler_shift(self):
        return self.field(0x304, 11, 8)

    @property
    def nci_shift(self):
        return self.field(0x304, 20, 16)

    @property
    def range_mode(self):
        return self.field(0x310, 1, 0)

    @property
    def doppler_mode(self):
        return self.field(0x310, 6, 4)

    @property
    def os_rank(self):
        return self.field(0x310, 13, 8)

    @property
    def range_guard(self):
        return self.field(0x314, 4, 0)

    @property
    def range_train(self):
        return self.field(0x314, 12, 8)

    @property
    def doppler_guard(self):
        return self.field(0x318, 4, 0)

    @property
    def doppler_train(self):
        return self.field(0x318, 12, 8)

    @property
    def range_scale(self):
        return self.field(0x31C, 15, 0)

    @property
    def doppler_scale(self):
        return self.field(0x31C, 31, 16)

    @property
    def list_depth(self):
        return self.field(0x320, 10, 0)

    @property
    def aoa_enable(self):
        return bool(self.field(0x340, 0, 0))

    @property
    def beam_shift(self):
        return self.field(0x340, 12, 8)

    @property
    def az_count(self):
        return self.field(0x344, 9, 0)

    @property
    def el_count(self):
        return self.field(0x344, 25, 16)

    def cube_base(self, buffer, exponent):
        low = 0x2C0 + 16 * buffer + (8 if exponent else 0)
        return (self.registers[low] & 0xFFFFF000) | (self.field(low + 4, 7, 0) << 32)


def read_packets(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:8] != b"CTGPKT01":
        raise ValueError(f"{path}: not a packet file")
    (count,) = struct.unpack_from("<I", data, 8)
    offset = 12
    packets = []
    for _ in range(count):
        (length,) = struct.unpack_from("<I", data, offset)
        offset += 4
        packets.append(data[offset:offset + length])
        offset += length
    return packets


def read_cube_writes(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:8] != b"CTGCUB01":
        raise ValueError(f"{path}: not a cube write file")
    (count,) = struct.unpack_from("<I", data, 8)
    offset = 12
    writes = []
    for _ in range(count):
        address, length = struct.unpack_from("<QI", data, offset)
        offset += 12
        writes.append((address, data[offset:offset + length]))
        offset += length
    return writes


def read_backend(path):
    """Model export of the back end (CTGBEF01), one dictionary per frame."""
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:8] != b"CTGBEF01":
        raise ValueError(f"{path}: not a back-end file")
    (count,) = struct.unpack_from("<I", data, 8)
    offset = 12
    frames = []
    for _ in range(count):
        frame, buffer, rows, slots, bins, found, kept, overwritten = struct.unpack_from("<8I", data, offset)
        offset += 32
        entry = {"frame": frame, "buffer": buffer, "rows": rows, "slots": slots, "bins": bins, "found": found,
                 "overwritten": overwritten, "header": data[offset:offset + 32]}
        offset += 32
        pairs = rows // 2
        records = pairs * slots * bins
        z = np.frombuffer(data, dtype="<i2", count=records * 64, offset=offset).astype(np.int64)
        offset += records * 128
        z = z.reshape(pairs, slots, bins, 2, LANES, 2)
        entry["z"] = z[..., 0] + 1j * z[..., 1]
        entry["z_int"] = z
        entry["records"] = np.frombuffer(data, dtype=np.uint8, count=records * 64, offset=offset).reshape(
            pairs, slots, bins, 64)
        offset += records * 64
        entry["exponents"] = np.frombuffer(data, dtype=np.uint8, count=records, offset=offset).reshape(
            pairs, slots, bins)
        offset += records
        entry["sums"] = np.frombuffer(data, dtype="<u8", count=rows * bins, offset=offset).reshape(rows, bins)
        offset += rows * bins * 8
        entry["map"] = np.frombuffer(data, dtype="<u4", count=rows * bins, offset=offset).reshape(rows, bins)
        offset += rows * bins * 4
        entry["list"] = [data[offset + 32 * n:offset + 32 * n + 32] for n in range(kept)]
        offset += 32 * kept
        frames.append(entry)
    if offset != len(data):
        raise ValueError(f"{path}: {len(data) - offset} bytes left after {count} frames")
    return frames
