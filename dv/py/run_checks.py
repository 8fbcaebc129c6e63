#!/usr/bin/env python3
import argparse
import math
import os
import random
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
SLOPE = 25e12

TARGET_SCENE = """seed 21
noise_dbfs -65
target range_m=12.5 velocity_mps=8.0 azimuth_deg=-20 elevation_deg=4 amplitude_dbfs=-18
target range_m=31.0 velocity_mps=-14.0 azimuth_deg=12 elevation_deg=-6 amplitude_dbfs=-24
target range_m=47.0 velocity_mps=2.5 azimuth_deg=35 elevation_deg=0 amplitude_dbfs=-30
"""

INTERFERENCE_SCENE = """seed 5
noise_dbfs -70
target range_m=20 velocity_mps=3 amplitude_dbfs=-30
interferer amplitude_dbfs=-6 relative_slope_hz_per_s=4e13 crossing_cycle=600 chirps=2,5-7 lanes=0x0f0f
interferer amplitude_dbfs=-12 relative_slope_hz_per_s=-2e13 crossing_cycle=300 chirps=9 lanes=0xffff
"""

# Three targets at 30 m of the 77 GHz example in "Automotive Radar"
# (chapter 20), sections 20.3 and 20.9, closing at 36.1 and 22.2 m/s and
# opening at 5.56 m/s, with the chapter's ramp rate of 1,000 GHz/s
CHAPTER_SCENE = """seed 2020
carrier_hz 77e9
slope_hz_per_s 1e12
noise_dbfs -30
target range_m=30 velocity_mps=-36.1 amplitude_dbfs=-20
target range_m=30 velocity_mps=-22.2 amplitude_dbfs=-20
target range_m=30 velocity_mps=5.56 amplitude_dbfs=-20
"""

TONE_SCENE = """seed 3
noise_dbfs -80
tone frequency_hz=3.1e6 level_dbfs=-6
"""


def frame_size(slots, log2_chirps, log2_fft, decim):
    return slots | (log2_chirps << 8) | (log2_fft << 16) | (decim << 24)


def write_config(path, registers, window=None):
    with open(path, "w") as handle:
        for address, value in registers.items():
            handle.write(f"reg 0x{address:03x} 0x{value:08x}\n")
        if window is not None:
            for index, weight in enumerate(window):
                handle.write(f"table 0 {index} {weight}\n")


def write_tables_config(path, registers, tables):
    with open(path, "w") as handle:
        for address, value in registers.items():
            handle.write(f"reg 0x{address:03x} 0x{value:08x}\n")
        for table, values in tables.items():
            for index, value in enumerate(values):
                handle.write(f"table {table} {index} {value}\n")


def hann_table(points):
    # Periodic Hann on the unsigned 16-bit scale with 32768 for unity
    return [min(65535, int(math.floor(32768.0 * (0.5 - 0.5 * math.cos(2.0 * math.pi * n / points)) + 0.5)))
            for n in range(points)]


def window_table(points, entries):
    """Periodic Hann over the first points entries, unity beyond."""
    return hann_table(points) + [32768] * (entries - points)


class Runner:
    def __init__(self, tools, work):
        self.tools = tools
        self.work = work
        self.passed = 0
        self.failed = 0
        os.makedirs(work, exist_ok=True)

    def path(self, name):
        return os.path.join(self.work, name)

    def write(self, name, text):
        with open(self.path(name), "w") as handle:
            handle.write(text)
        return self.path(name)

    def run(self, command):
        print("  $ " + " ".join(command), flush=True)
        try:
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, timeout=900)
        except (OSError, subprocess.TimeoutExpired) as error:
            print(f"  {error}")
            return 1
        for line in result.stdout.splitlines():
            print("    " + line)
        return result.returncode

    def case(self, name, steps, expect_failure_of_last=False):
        ok = True
        for index, command in enumerate(steps):
            code = self.run(command)
            last = index == len(steps) - 1
            if last and expect_failure_of_last:
                ok = ok and code != 0
            else:
                ok = ok and code == 0
            if not ok:
                break
        print(("PASS " if ok else "FAIL ") + name, flush=True)
        if ok:
            self.passed += 1
        else:
            self.failed += 1

    def damage(self, source, target, offset):
        # Flip one bit of the first packet, counted past the file's own header
        try:
            with open(source, "rb") as handle:
                data = bytearray(handle.read())
            data[16 + offset] ^= 0x10
            with open(target, "wb") as handle:
                handle.write(data)
        except (OSError, IndexError) as error:
            print(f"  cannot damage {source}: {error}")

    def scene_tool(self, *arguments):
        return [os.path.join(self.tools, "ctg_scene"), *arguments]

    def model_tool(self, *arguments):
        return [os.path.join(self.tools, "ctg_model"), *arguments]

    def python(self, script, *arguments):
        return [sys.executable, os.path.join(HERE, script), *arguments]

    def float_check(self, name, *arguments):
        return self.python("check_cfar_float.py", "--config", self.path(f"{name}.cfg"), "--schedule",
                           self.path(f"{name}.sched"), "--samples", self.path(f"{name}.adc"), "--backend",
                           self.path(f"{name}.be"), *arguments)


def angle_cases(run, slope):
    import random

    import check_angle as ca

    chirp_cycles = 1225  # reset profile: IDLE 200 + RAMP_LEN 1025
    light = 299792458.0

    def registers(slots, log2_chirps, bins, az_count, el_count, shift):
        return {0x100: frame_size(slots, log2_chirps, 9, 1), 0x104: 400000, 0x294: bins << 16, 0x300: 1,
                0x304: 0x000A0000 | (log2_chirps << 8), 0x310: 0x00000001, 0x314: 0x00000402, 0x31C: 0x00000600, 0x320: 1024,
                0x340: 1 | (shift << 8), 0x344: (el_count << 16) | az_count}

    def velocity(doppler_bin, slots, chirps):
        return doppler_bin / (chirps * slots * chirp_cycles / 50e6) * light / (2 * 77e9)

    def range_of(bin_centre, doppler_hz):
        # Beat plus Doppler on the centre of a range bin of 25 Msps at 512 points
        return (bin_centre * 25e6 / 512 - doppler_hz) * light / (2 * float(slope))

    weights = [8192] * 4 + [0] * 12 + [8192] * 4 + [0] * 12

    def angle_run(name, slots, log2_chirps, bins, az_count, el_count, shift, targets, noise, expect=True,
                  calibration=None, steps=None, extra=(), seed=1):
        chirps = 1 << log2_chirps
        tables = {3: weights}
        tables.update(ca.angle_tables(az_count, el_count, list(range(slots)), chirps, calibration, steps))
        ca.write_config(run.path(f"{name}.cfg"), registers(slots, log2_chirps, bins, az_count, el_count, shift),
                        tables)
        lines = [f"seed {seed}", f"noise_dbfs {noise}"]
        cells = []
        for range_bin, doppler_bin, az, el, dbfs in targets:
            speed = velocity(doppler_bin, slots, chirps)
            doppler_hz = 2 * 77e9 * speed / light
            lines.append(f"target range_m={range_of(range_bin, doppler_hz):.6f} velocity_mps={speed:.6f} "
                         f"azimuth_deg={az:.6f} elevation_deg={el:.6f} amplitude_dbfs={dbfs}")
            near = ca.nearest_vector(az, el, az_count, el_count)
            cells.append(f"{range_bin}:{doppler_bin % chirps}:{near[0]}:{near[1]}")
        scene = run.write(f"{name}.scene", "\n".join(lines) + "\n")
        check = run.python("check_angle.py", "--config", run.path(f"{name}.cfg"), "--backend", run.path(f"{name}.be"),
                           *(["--expect", ",".join(cells)] if expect else []), *extra)
        model = run.model_tool("--config", run.path(f"{name}.cfg"), "--build", "full", "--scene", scene,
                               "--slope", slope, "--backend", run.path(f"{name}.be"))
        return model, check

    def off_grid(az_count, el_count, az, el, dx, dz):
        ux, uz = ca.grid_u(az_count, el_count)
        return ca.direction_deg(ux[az] + dx * 1.5 / az_count, uz[el] + dz * 1.0 / el_count)

    # Three moving point targets, 12 slots, 32 x 8 vectors
    targets = [(43, 3, *off_grid(32, 8, 20, 5, 0.3, -0.2), -20), (31, -5, *off_grid(32, 8, 7, 1, -0.25, 0.3), -24),
               (20, 6, *off_grid(32, 8, 25, 6, 0.1, 0.1), -28)]
    model, check = angle_run("angle_points_s12", 12, 4, 64, 32, 8, 20, targets, -60)
    run.case("model_angle_point_targets_s12", [model, check])
    wrong = registers(12, 4, 64, 32, 8, 19)
    tables = {3: weights}
    tables.update(ca.angle_tables(32, 8, list(range(12)), 16))
    ca.write_config(run.path("angle_wrong.cfg"), wrong, tables)
    run.case("model_angle_wrong_beam_shift_is_caught", [
        run.python("check_angle.py", "--config", run.path("angle_wrong.cfg"), "--backend",
                   run.path("angle_points_s12.be")),
    ], expect_failure_of_last=True)

    # TDM correction: targets on grid directions at Doppler bins 7 and -6 of
    # 16 with six slots. Without the steps the slot phase moves them by
    # 0.78 and 0.67 of a grid step in azimuth, to the next vector.
    targets = [(40, 7, *off_grid(32, 4, 12, 1, 0.0, 0.0), -20), (24, -6, *off_grid(32, 4, 19, 2, 0.0, 0.0), -22)]
    model, check = angle_run("angle_tdm_s6", 6, 4, 64, 32, 4, 19, targets, -60)
    run.case("model_angle_tdm_correction_s6", [model, check])
    model, check = angle_run("angle_tdm_off_s6", 6, 4, 64, 32, 4, 19, targets, -60, steps=[0] * 6)
    run.case("model_angle_tdm_steps_zero_is_caught", [model, check], expect_failure_of_last=True)

    # Edges of the grid: peaks in the corners, neighbours off the grid read 0
    targets = [(30, 2, *off_grid(16, 4, 0, 0, -0.2, -0.2), -20), (44, -3, *off_grid(16, 4, 15, 3, 0.2, 0.2), -22)]
    model, check = angle_run("angle_edges", 4, 5, 64, 16, 4, 19, targets, -60)
    run.case("model_angle_grid_edges_s4", [model, check])

    # Random scenes at several sizes, calibration and steps not unity
    generator = random.Random(7)
    sizes = [(1, 4, 32, 16, 1, 14), (4, 5, 48, 12, 4, 17), (3, 6, 32, 5, 3, 16), (12, 4, 32, 32, 16, 20),
             (12, 8, 16, 1, 1, 20)]
    for slots, log2_chirps, bins, az_count, el_count, shift in sizes:
        chirps = 1 << log2_chirps
        targets = []
        for _ in range(4):
            az = generator.randrange(az_count)
            el = generator.randrange(el_count)
            targets.append((generator.randrange(4, bins - 4), generator.randrange(-chirps // 2, chirps // 2),
                            *off_grid(az_count, el_count, az, el, generator.uniform(-0.3, 0.3),
                                      generator.uniform(-0.3, 0.3)), generator.uniform(-30, -18)))
        calibration = []
        for _ in range(ca.CHANNELS):
            gain, phase = generator.uniform(0.5, 1.2), generator.uniform(0, 2 * math.pi)
            i, q = round(16384 * gain * math.cos(phase)), round(16384 * gain * math.sin(phase))
            calibration.append((i & 0xFFFF) | ((q & 0xFFFF) << 16))
        steps = [generator.randrange(65536) for _ in range(12)]
        name = f"angle_random_s{slots}_nc{chirps}_{az_count}x{el_count}"
        model, check = angle_run(name, slots, log2_chirps, bins, az_count, el_count, shift, targets, -50,
                                 expect=False, calibration=calibration, steps=steps, seed=generator.randrange(1000))
        run.case(f"model_{name}", [model, check])


# FLOAT CFAR CASES
# These follow the settings of the random top-level back-end cases. The
# front end has one profile in every slot, D = 1, no range window,
# RANGE_SHIFT = LOG2_FFT and random transmitters per slot. Noise at -60 dBFS
# carries two weak targets centred on map rows, and the CFAR scales sit near
# each arm's mean so that noise cells often pass. The random parts are drawn
# here, so the scenes are of the same kind as the harness's, not the same.

BACKEND_SIZES = (
    ("backend_size_s1_nc256", 1, 8, 7, 64),
    ("backend_size_s12_nc16", 12, 4, 7, 128),
    ("backend_size_n1024", 1, 4, 10, 1024),
)

# Range mode, Doppler mode, OS rank, Gr, Tr, Gd, Td, M, random weights
CFAR_SWEEPS = (
    ("backend_cfar_arm_modes", 2, 4, 64, (
        (1, 0, 1, 2, 8, 2, 4, 1024, False), (2, 0, 1, 1, 4, 2, 4, 1024, False), (3, 0, 1, 3, 2, 2, 4, 1024, True),
        (0, 1, 1, 2, 8, 2, 4, 1024, False), (0, 2, 1, 2, 8, 1, 3, 1024, False), (0, 3, 1, 2, 8, 0, 5, 1024, False),
        (2, 3, 1, 2, 6, 1, 2, 1024, True), (0, 0, 1, 2, 8, 2, 4, 1024, False))),
    ("backend_cfar_os_ranks", 2, 5, 64, (
        (1, 4, 1, 2, 8, 2, 4, 1024, False), (1, 4, 6, 2, 8, 2, 4, 1024, False), (1, 4, 8, 2, 8, 2, 4, 1024, False),
        (0, 4, 12, 2, 8, 1, 6, 1024, False))),
    ("backend_cfar_limits", 1, 6, 34, (
        (1, 1, 1, 0, 16, 0, 16, 1024, True), (2, 3, 1, 15, 1, 15, 1, 1, False), (3, 2, 1, 1, 15, 1, 15, 2, False),
        (1, 4, 24, 4, 12, 4, 12, 1024, True), (1, 4, 1, 12, 4, 12, 4, 7, True))),
)

CFAR_SLOPE = 30e12
LIGHT = 299792458.0


class BackendSetting:
    def __init__(self, generator, slots, log2_chirps, log2_fft, bin_count):
        self.slots, self.log2_chirps, self.log2_fft, self.bin_count = slots, log2_chirps, log2_fft, bin_count
        self.first_bin = 0
        self.range_window = None
        self.range_shift = log2_fft
        self.decim = 0
        self.idle, self.adc_start = 40, 1
        self.ramp = (1 << log2_fft) + 4
        self.tx_lead = 8
        self.range_mode, self.doppler_mode, self.os_rank = 1, 1, 1
        self.range_guard, self.range_train, self.doppler_guard, self.doppler_train = 2, 8, 2, 4
        self.range_scale = self.doppler_scale = 0x800
        self.doppler_window = False
        self.doppler_shift, self.nci_shift = 5, 10
        self.list_depth = 1024
        self.weights = None
        self.slot_words = []
        for t in range(12):
            enable = 1 << generator.randrange(12)
            if generator.randrange(4) == 0:
                enable |= generator.randrange(1, 0x1000)
            codes = [generator.randrange(64) for _ in range(12)]
            self.slot_words.append((enable | ((t % 4) << 16), sum(codes[m] << (6 * m) for m in range(5)),
                                    sum(codes[5 + m] << (6 * m) for m in range(5)), codes[10] | (codes[11] << 6)))

    @property
    def chirps(self):
        return 1 << self.log2_chirps

    def mean_weights(self):
        weight = math.floor(65536 / (2 * self.range_train) + 0.5) if self.range_train else 0
        self.weights = ([weight] * self.range_train + [0] * (16 - self.range_train)) * 2

    def busy_scales(self, generator):
        k = 1.0 + 0.3 * generator.randrange(1000) / 1000.0
        self.range_scale = int(256.0 * k)
        cells = {1: 2 * self.doppler_train, 2: self.doppler_train, 3: self.doppler_train}.get(self.doppler_mode, 1)
        self.doppler_scale = max(1, math.floor(256.0 * k / cells + 0.5))

    def quiet_shift(self, generator):
        return (self.log2_chirps - 3 if self.log2_chirps > 3 else 0) + generator.randrange(2)

    def loop_cycles(self):
        return self.slots * (self.idle + self.ramp)

    def write(self, path):
        registers = {0x100: frame_size(self.slots, self.log2_chirps, self.log2_fft, self.decim),
                     0x104: self.chirps * self.loop_cycles() + 200,
                     0x290: (1 if self.range_window else 0) | (self.range_shift << 4),
                     0x294: (self.bin_count << 16) | self.first_bin, 0x300: 1,
                     0x304: (1 if self.doppler_window else 0) | (self.doppler_shift << 8) | (self.nci_shift << 16),
                     0x310: self.range_mode | (self.doppler_mode << 4) | (self.os_rank << 8),
                     0x314: self.range_guard | (self.range_train << 8),
                     0x318: self.doppler_guard | (self.doppler_train << 8),
                     0x31C: self.range_scale | (self.doppler_scale << 16), 0x320: self.list_depth}
        for p in range(4):
            registers.update({0x120 + 16 * p: self.idle, 0x124 + 16 * p: self.ramp, 0x128 + 16 * p: self.adc_start,
                              0x12C + 16 * p: self.tx_lead})
        for t, words in enumerate(self.slot_words):
            for n, word in enumerate(words):
                registers[0x160 + 16 * t + 4 * n] = word
        tables = {2: window_table(self.chirps, 256), 3: self.weights}
        if self.range_window:
            tables[0] = self.range_window
        write_tables_config(path, registers, tables)


def centred_target(setting, generator, bin_centre, dbfs):
    """A target whose beat plus Doppler shift falls on the centre of an FFT
    bin, with a Doppler phase step of up to half a cycle per loop."""
    cycles = generator.randrange(1000) / 1000.0 - 0.5
    doppler = cycles * 50e6 / setting.loop_cycles()
    bin_hz = 50e6 / (1 << setting.decim) / (1 << setting.log2_fft)
    range_m = (bin_centre - doppler / bin_hz) * bin_hz * LIGHT / (2.0 * CFAR_SLOPE)
    velocity = doppler * LIGHT / (2.0 * 77e9)
    return f"target range_m={range_m:.6f} velocity_mps={velocity:.6f} amplitude_dbfs={dbfs}"


def busy_scene(setting, generator):
    lines = [f"seed {generator.randrange(1 << 32)}", f"slope_hz_per_s {CFAR_SLOPE:g}", "noise_dbfs -60"]
    for k in range(2):
        row = 4 + generator.randrange(setting.bin_count - 8)
        lines.append(centred_target(setting, generator, setting.first_bin + row, -30 - 10 * k))
    return "\n".join(lines) + "\n"


def float_run(run, name, setting, scene, *arguments):
    setting.write(run.path(f"{name}.cfg"))
    scene_path = run.write(f"{name}.scene", scene)
    return [
        run.model_tool("--config", run.path(f"{name}.cfg"), "--build", "full", "--scene", scene_path,
                       "--schedule", run.path(f"{name}.sched"), "--adc-out", run.path(f"{name}.adc"),
                       "--backend", run.path(f"{name}.be")),
        run.float_check(name, *arguments),
    ]


def cfar_float_cases(run):
    run.case("model_cfar_float_filters_against_loops", [run.python("check_cfar_float.py", "--self-test", "40")])
    generator = random.Random(77)
    for case, slots, log2_chirps, log2_fft, bin_count in BACKEND_SIZES:
        setting = BackendSetting(generator, slots, log2_chirps, log2_fft, bin_count)
        setting.first_bin = 2 * generator.randrange(((1 << log2_fft) - bin_count) // 2 + 1)
        setting.doppler_window = generator.randrange(2) == 1
        setting.doppler_shift = min(log2_chirps + 1, setting.quiet_shift(generator))
        setting.nci_shift = generator.randrange(4)
        setting.busy_scales(generator)
        setting.mean_weights()
        run.case(f"model_cfar_float_{case}", float_run(run, case, setting, busy_scene(setting, generator)))

    for case, slots, log2_chirps, bin_count, rows in CFAR_SWEEPS:
        steps = []
        for n, row in enumerate(rows):
            setting = BackendSetting(generator, slots, log2_chirps, 7, bin_count)
            (setting.range_mode, setting.doppler_mode, setting.os_rank, setting.range_guard, setting.range_train,
             setting.doppler_guard, setting.doppler_train, setting.list_depth, random_weights) = row
            setting.doppler_shift = setting.quiet_shift(generator)
            setting.nci_shift = generator.randrange(3)
            setting.busy_scales(generator)
            setting.mean_weights()
            if random_weights:
                for j in range(setting.range_train):
                    setting.weights[j] = generator.randrange(65536)
                    setting.weights[16 + j] = generator.randrange(65536)
            setting.doppler_window = True
            steps += float_run(run, f"{case}_{n}", setting, busy_scene(setting, generator))
        run.case(f"model_cfar_float_{case}", steps)

    # The top-level chapter example: 51.2 us of sampling and 5 us between
    # chirps, N = 1,024 at 25 Msps, Hann in range and Doppler, default CFAR
    setting = BackendSetting(generator, 1, 8, 10, 64)
    setting.decim = 1
    setting.idle, setting.ramp, setting.adc_start, setting.tx_lead = 250, 2560, 2560 - 2048, 10
    setting.slot_words[0] = (1,) + setting.slot_words[0][1:]
    setting.range_window = hann_table(1024)
    setting.range_shift = 10
    setting.doppler_window = True
    setting.mean_weights()
    slope, shifts = 500e6 / 0.5e-3, (18.5e3, 11.4e3, -2.8e3)
    lines = [f"seed {generator.randrange(1 << 32)}", f"slope_hz_per_s {slope:g}", "noise_dbfs -70"]
    lines += [f"target range_m=30 velocity_mps={shift * LIGHT / (2.0 * 77e9):.6f} amplitude_dbfs=-20"
              for shift in shifts]
    bin_hz, period = 25e6 / 1024, 2810 / 50e6
    cells = [f"{math.floor((2 * slope * 30 / LIGHT + shift) / bin_hz + 0.5)}:"
             f"{math.floor(shift * period * 256 + 0.5) % 256}" for shift in shifts]
    name = "backend_chapter_example"
    steps = float_run(run, name, setting, "\n".join(lines) + "\n", "--expect-detections", "3", "--expect-cells",
                      ",".join(cells))
    run.case(f"model_cfar_float_{name}", steps)

    # Map well above its LSB: noise at -40 dBFS, Hann in range and Doppler,
    # CA in range and GO in Doppler with scales near the mean, so that many
    # cells lie close to a threshold while the band stays narrow
    setting = BackendSetting(generator, 4, 5, 8, 96)
    setting.first_bin = 16
    setting.range_window = window_table(256, 1024)
    setting.range_shift = 7
    setting.doppler_window = True
    setting.doppler_shift, setting.nci_shift = 2, 4
    setting.range_mode, setting.doppler_mode = 1, 2
    setting.range_guard, setting.range_train, setting.doppler_guard, setting.doppler_train = 2, 6, 1, 4
    setting.busy_scales(generator)
    setting.mean_weights()
    lines = [f"seed {generator.randrange(1 << 32)}", f"slope_hz_per_s {CFAR_SLOPE:g}", "noise_dbfs -40"]
    for dbfs in (-22, -28, -34):
        lines.append(centred_target(setting, generator, setting.first_bin + 8 + generator.randrange(80), dbfs))
    run.case("model_cfar_float_fine_levels", float_run(run, "fine", setting, "\n".join(lines) + "\n"))

    # The check fails on a wrong Doppler guard, a missing file and an
    # unparsed configuration line
    setting.doppler_guard = 3
    setting.write(run.path("fine_wrong_guard.cfg"))
    run.case("model_cfar_float_wrong_guard_is_caught", [
        run.python("check_cfar_float.py", "--config", run.path("fine_wrong_guard.cfg"), "--schedule",
                   run.path("fine.sched"), "--samples", run.path("fine.adc"), "--backend", run.path("fine.be")),
    ], expect_failure_of_last=True)
    run.case("model_cfar_float_missing_file_is_caught", [
        run.python("check_cfar_float.py", "--config", run.path("fine.cfg"), "--schedule", run.path("fine.sched"),
                   "--samples", run.path("fine_absent.adc"), "--backend", run.path("fine.be")),
    ], expect_failure_of_last=True)
    with open(run.path("fine.cfg")) as handle:
        text = handle.read()
    run.write("fine_unparsed.cfg", text + "reg 0x31C\n")
    run.case("model_cfar_float_unparsed_line_is_caught", [
        run.python("check_cfar_float.py", "--config", run.path("fine_unparsed.cfg"), "--schedule",
                   run.path("fine.sched"), "--samples", run.path("fine.adc"), "--backend", run.path("fine.be")),
    ], expect_failure_of_last=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tools", required=True, help="folder with ctg_scene and ctg_model")
    parser.add_argument("--work", required=True)
    options = parser.parse_args()
    run = Runner(options.tools, options.work)
    slope = f"{SLOPE:g}"

    # Scene generator alone
    targets = run.write("targets.scene", TARGET_SCENE)
    run.case("scene_targets", [
        run.scene_tool("--scene", targets, "--slope", slope, "--out", run.path("targets.adc"),
                       "--simple-schedule", "chirps=36,slots=12,idle=150,ramp=1100,window=20,length=1024,dither=1",
                       "--write-schedule", run.path("targets.sched")),
        run.python("check_scene.py", "--scene", targets, "--slope", slope, "--samples", run.path("targets.adc"),
                   "--schedule", run.path("targets.sched")),
    ])
    run.case("scene_targets_wrong_slope_is_caught", [
        run.python("check_scene.py", "--scene", targets, "--slope", f"{SLOPE * 1.02:g}",
                   "--samples", run.path("targets.adc"), "--schedule", run.path("targets.sched")),
    ], expect_failure_of_last=True)
    interference = run.write("interference.scene", INTERFERENCE_SCENE)
    run.case("scene_interference", [
        run.scene_tool("--scene", interference, "--slope", slope, "--out", run.path("interference.adc"),
                       "--simple-schedule", "chirps=12,slots=4,idle=120,ramp=1100,window=20,length=1024",
                       "--write-schedule", run.path("interference.sched")),
        run.python("check_scene.py", "--scene", interference, "--slope", slope,
                   "--samples", run.path("interference.adc"), "--schedule", run.path("interference.sched")),
    ])
    tone = run.write("tone.scene", TONE_SCENE)
    run.case("scene_tone", [
        run.scene_tool("--scene", tone, "--out", run.path("tone.adc"), "--span", "100,4096"),
        run.python("check_scene.py", "--scene", tone, "--samples", run.path("tone.adc")),
    ])

    # Model front end on a reduced frame with dither and decimation by 2
    reduced = {0x100: frame_size(3, 4, 9, 1), 0x104: 200000, 0x10C: 0x5A5A0005, 0x294: 512 << 16}
    config = run.path("reduced.cfg")
    write_config(config, reduced)
    run.case("model_targets_reduced_frame", [
        run.model_tool("--config", config, "--frames", "2", "--first-start", "40", "--scene", targets,
                       "--slope", slope, "--schedule", run.path("reduced.sched"), "--adc-out",
                       run.path("reduced.adc"), "--decimated", run.path("reduced.dec")),
        run.python("check_scene.py", "--scene", targets, "--slope", slope, "--samples", run.path("reduced.adc"),
                   "--schedule", run.path("reduced.sched")),
        run.python("check_targets.py", "--scene", targets, "--slope", slope, "--schedule",
                   run.path("reduced.sched"), "--decimated", run.path("reduced.dec"), "--decimation", "2"),
    ])

    # Two default frames, each with its own dither
    write_config(run.path("default.cfg"), {0x10C: 0xACE10005})
    run.case("model_targets_default_frames", [
        run.model_tool("--config", run.path("default.cfg"), "--frames", "2", "--scene", targets, "--slope", slope,
                       "--schedule", run.path("default.sched"), "--decimated", run.path("default.dec")),
        run.python("check_targets.py", "--scene", targets, "--slope", slope, "--schedule",
                   run.path("default.sched"), "--decimated", run.path("default.dec"), "--decimation", "2"),
    ])

    # Head build packets and full build cube writes on a reduced frame
    head = dict(reduced)
    head.update({0x290: 0x71, 0x294: (100 << 16) | 6, 0x2A0: 0x33445566, 0x2A4: 0x1122, 0x2A8: 0xCCDDEEFF,
                 0x2AC: 0xAABB, 0x2B0: 0x88B6, 0x2B4: 16})
    write_config(run.path("head.cfg"), head, hann_table(512))
    run.case("model_head_packets", [
        run.model_tool("--config", run.path("head.cfg"), "--frames", "2", "--first-start", "7", "--scene", targets,
                       "--slope", slope, "--generation", "9", "--time-zero", "1000000",
                       "--schedule", run.path("head.sched"), "--blanked", run.path("head.fin"),
                       "--packets", run.path("head.pkt")),
        run.python("check_stream.py", "--config", run.path("head.cfg"), "--schedule", run.path("head.sched"),
                   "--blanked", run.path("head.fin"), "--packets", run.path("head.pkt")),
    ])
    for name, offset in (("record", 1000), ("header", 23)):
        damaged = run.path(f"head_{name}.pkt")
        run.damage(run.path("head.pkt"), damaged, offset)
        run.case(f"model_head_damaged_{name}_is_caught", [
            run.python("check_stream.py", "--config", run.path("head.cfg"), "--schedule", run.path("head.sched"),
                       "--blanked", run.path("head.fin"), "--packets", damaged),
        ], expect_failure_of_last=True)
    full = dict(reduced)
    full.update({0x290: 0x60, 0x294: (64 << 16) | 30, 0x2C0: 0x40000000, 0x2C4: 0x12, 0x2C8: 0x40800000,
                 0x2CC: 0x12, 0x2D0: 0x00200000, 0x2D8: 0x00300000})
    write_config(run.path("full.cfg"), full)
    run.case("model_full_cube_writes", [
        run.model_tool("--config", run.path("full.cfg"), "--build", "full", "--frames", "2", "--scene", targets,
                       "--slope", slope, "--schedule", run.path("full.sched"), "--blanked", run.path("full.fin"),
                       "--cube", run.path("full.cub")),
        run.python("check_stream.py", "--config", run.path("full.cfg"), "--schedule", run.path("full.sched"),
                   "--blanked", run.path("full.fin"), "--cube", run.path("full.cub")),
    ])

    # Interference mitigation against its own NumPy implementation
    ifm = dict(reduced)
    ifm.update({0x280: 0x06034041, 0x284: 3000})
    with open(run.path("ifm.cfg"), "w") as handle:
        for address, value in ifm.items():
            handle.write(f"reg 0x{address:03x} 0x{value:08x}\n")
        for index in range(16):
            handle.write(f"table 1 {index} {min(32768, 4681 * (index + 1))}\n")
    run.case("model_interference_mitigation", [
        run.model_tool("--config", run.path("ifm.cfg"), "--frames", "2", "--scene", interference, "--slope", slope,
                       "--schedule", run.path("ifm.sched"), "--decimated", run.path("ifm.dec"),
                       "--blanked", run.path("ifm.fin"), "--packets", run.path("ifm.pkt"),
                       "--summary", run.path("ifm.sum")),
        run.python("check_ifm.py", "--config", run.path("ifm.cfg"), "--decimated", run.path("ifm.dec"),
                   "--blanked", run.path("ifm.fin"), "--summary", run.path("ifm.sum"), "--min-hit-chirps", "5"),
        run.python("check_stream.py", "--config", run.path("ifm.cfg"), "--schedule", run.path("ifm.sched"),
                   "--blanked", run.path("ifm.fin"), "--packets", run.path("ifm.pkt"), "--ifm-hit", "2,5,6,7,9"),
    ])

    # Frame by frame with a generation change. Every frame of the first
    # generation overruns its short period, the second has its own grid.
    first = dict(reduced)
    first.update({0x104: 50000, 0x164: 0x0FFFFFFF, 0x16C: 0x0FFF})
    write_config(run.path("gen_first.cfg"), first)
    second = dict(reduced)
    second.update({0x104: 150000, 0x10C: 0x13570001, 0x120: 180, 0x12C: 40, 0x170: 0x00010C30,
                   0x174: 0x2AAAAAAA})
    write_config(run.path("gen_second.cfg"), second)
    timing = ["--config", run.path("gen_first.cfg"), "--apply", "2:" + run.path("gen_second.cfg"), "--frames", "4",
              "--first-start", "33", "--first-frame", "254", "--generation", "255", "--time-zero", "5000"]
    run.case("model_generation_change_schedule", [
        run.model_tool(*timing, "--schedule", run.path("gen.sched"), "--summary", run.path("gen.sum")),
        run.python("check_schedule.py", *timing, "--schedule", run.path("gen.sched"),
                   "--summary", run.path("gen.sum"), "--min-overruns", "2"),
    ])
    early = list(timing)
    early[early.index("--apply") + 1] = "1:" + run.path("gen_second.cfg")
    run.case("model_generation_change_wrong_boundary_is_caught", [
        run.python("check_schedule.py", *early, "--schedule", run.path("gen.sched")),
    ], expect_failure_of_last=True)

    # Range FFT against float64 at 1,024 points, rectangular and Hann
    sqnr = {0x100: frame_size(1, 4, 10, 0), 0x104: 100000, 0x124: 1100, 0x294: 1024 << 16, 0x290: 0x00}
    write_config(run.path("sqnr.cfg"), sqnr)
    hann = dict(sqnr)
    hann[0x290] = 0x01
    write_config(run.path("sqnr_hann.cfg"), hann, hann_table(1024))
    for name, cfg, floor in (("rectangular", "sqnr.cfg", "72"), ("hann", "sqnr_hann.cfg", "72")):
        run.case(f"model_range_fft_sqnr_{name}", [
            run.model_tool("--config", run.path(cfg), "--scene", tone, "--blanked", run.path(f"sqnr_{name}.fin"),
                           "--fft", run.path(f"sqnr_{name}.fft")),
            run.python("check_range_fft.py", "--config", run.path(cfg), "--input", run.path(f"sqnr_{name}.fin"),
                       "--output", run.path(f"sqnr_{name}.fft"), "--min-sqnr", floor),
        ])

    # Back end: NumPy Doppler spectra and map, and an independent CFAR
    backend = dict(reduced)
    backend.update({0x100: frame_size(3, 4, 9, 1), 0x290: 0x81, 0x294: (160 << 16) | 32, 0x300: 1,
                    0x304: 0x00060401, 0x310: 0x00000011, 0x314: 0x00000402, 0x318: 0x00000301,
                    0x31C: 0x00AB0400, 0x320: 1024})
    tables = {0: hann_table(512), 2: hann_table(16), 3: [8192] * 4 + [0] * 12 + [8192] * 4 + [0] * 12}
    write_tables_config(run.path("backend_ca.cfg"), backend, tables)
    noisy = run.write("backend.scene", TARGET_SCENE.replace("noise_dbfs -65", "noise_dbfs -45"))
    run.case("model_backend_ca", [
        run.model_tool("--config", run.path("backend_ca.cfg"), "--build", "full", "--scene", noisy, "--slope", slope,
                       "--schedule", run.path("backend_ca.sched"), "--cube", run.path("backend_ca.cub"),
                       "--adc-out", run.path("backend_ca.adc"), "--backend", run.path("backend_ca.be")),
        run.python("check_backend.py", "--config", run.path("backend_ca.cfg"), "--schedule",
                   run.path("backend_ca.sched"), "--cube", run.path("backend_ca.cub"), "--backend",
                   run.path("backend_ca.be"), "--min-detections", "3"),
        run.float_check("backend_ca"),
    ])
    wrong = dict(backend)
    wrong[0x31C] = 0x00400400
    write_tables_config(run.path("backend_wrong.cfg"), wrong, tables)
    run.case("model_backend_wrong_scale_is_caught", [
        run.python("check_backend.py", "--config", run.path("backend_wrong.cfg"), "--schedule",
                   run.path("backend_ca.sched"), "--cube", run.path("backend_ca.cub"), "--backend",
                   run.path("backend_ca.be")),
    ], expect_failure_of_last=True)

    # OS and GO arms, no windows, a short list that overflows, buffer B
    backend.update({0x290: 0x80, 0x304: 0x00040300, 0x310: 0x00000342, 0x314: 0x00000203, 0x318: 0x00000402,
                    0x31C: 0x02000300, 0x320: 3})
    tables[3] = [10923] * 3 + [0] * 13 + [10923] * 3 + [0] * 13
    write_tables_config(run.path("backend_os.cfg"), backend, tables)
    run.case("model_backend_os_list_overflow", [
        run.model_tool("--config", run.path("backend_os.cfg"), "--build", "full", "--scene", noisy, "--slope", slope,
                       "--first-frame", "7", "--schedule", run.path("backend_os.sched"),
                       "--cube", run.path("backend_os.cub"), "--adc-out", run.path("backend_os.adc"),
                       "--backend", run.path("backend_os.be")),
        run.python("check_backend.py", "--config", run.path("backend_os.cfg"), "--schedule",
                   run.path("backend_os.sched"), "--cube", run.path("backend_os.cub"), "--backend",
                   run.path("backend_os.be"), "--min-detections", "4"),
        run.float_check("backend_os"),
    ])

    # The chapter example on one slot of 256 chirps at 25 Msps
    chapter = {0x100: frame_size(1, 8, 9, 1), 0x104: 400000, 0x120: 150, 0x124: 1100, 0x128: 20, 0x12C: 10,
               0x160: 1, 0x290: 0x81, 0x294: 32 << 16, 0x300: 1, 0x304: 0x00020801, 0x310: 0x00000011,
               0x314: 0x00000402, 0x318: 0x00000802, 0x31C: 0x00500400, 0x320: 16}
    write_tables_config(run.path("chapter.cfg"), chapter,
                        {0: hann_table(512), 2: hann_table(256), 3: [8192] * 4 + [0] * 12 + [8192] * 4 + [0] * 12})
    chapter_scene = run.write("chapter.scene", CHAPTER_SCENE)
    light, period = 299792458.0, 1250 / 50e6
    range_bin = math.floor(2 * 1e12 * 30 / light / (25e6 / 512) + 0.5)
    cells = [f"{range_bin}:{math.floor(2 * 77e9 * v / light * period * 256 + 0.5) % 256}" for v in (-36.1, -22.2, 5.56)]
    run.case("model_backend_chapter_example", [
        run.model_tool("--config", run.path("chapter.cfg"), "--build", "full", "--scene", chapter_scene,
                       "--schedule", run.path("chapter.sched"), "--cube", run.path("chapter.cub"),
                       "--adc-out", run.path("chapter.adc"), "--backend", run.path("chapter.be")),
        run.python("check_backend.py", "--config", run.path("chapter.cfg"), "--schedule", run.path("chapter.sched"),
                   "--cube", run.path("chapter.cub"), "--backend", run.path("chapter.be"),
                   "--expect-detections", "3", "--expect-cells", ",".join(cells)),
        run.float_check("chapter"),
    ])

    # Float spectra and SciPy CFAR on the settings of the top-level back-end
    # cases
    cfar_float_cases(run)

    # Angles: NumPy beamformer in float and from the specification's
    # integers, point targets at the nearest steering vector
    angle_cases(run, slope)

    print(f"{run.passed} passed, {run.failed} failed")
    return 0 if run.failed == 0 and run.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
