#!/usr/bin/env python3
import argparse
import struct
import sys

import numpy as np
from scipy import ndimage, signal

import ctg_files as cf

MAP_MAX = (1 << 24) - 1
CORE_SQNR_DB = 70.0  # least FFT-core SQNR at any size that the model's FFT tests allow
SIGMAS = 6.0
LOW_CELL = 16.0  # the power relation is reported over cells above this many LSBs
NEAR_DB = 3.0  # the band is reported over cells this close to a threshold
EXCLUDED_SHARE = 0.01  # most decisions of a frame that clipping near its limit may leave out
LOW16, HIGH16 = -32768.0, 32767.0
BFP_HIGH = 127.0 * 256.0  # largest decoded value at exponent 8

# Halfband taps h_k = h_(30-k) of the front-end datapath, 17 fraction bits
HALFBAND_HALF = {0: -276, 2: 609, 4: -1235, 6: 2255, 8: -3903, 10: 6753, 12: -12900, 14: 41377}


def halfband_taps():
    taps = np.zeros(31)
    for k, value in HALFBAND_HALF.items():
        taps[k] = taps[30 - k] = value
    taps[15] = 65536
    return taps / 2.0 ** 17


def saturate(values, low=LOW16, high=HIGH16):
    """sat on I and Q separately."""
    return np.clip(values.real, low, high) + 1j * np.clip(values.imag, low, high)


def clipped(values, low=LOW16, high=HIGH16):
    return int(np.count_nonzero((values.real < low) | (values.real > high))
               + np.count_nonzero((values.imag < low) | (values.imag > high)))


def clip_classes(values, margin, low=LOW16, high=HIGH16):
    """Per component, whether the hardware value is certainly the limit
    (exact) and whether it may or may not be clipped (near), for a value
    that the hardware reaches within margin."""
    exact, near = [], []
    for part in (values.real, values.imag):
        exact.append((part >= high + margin) | (part <= low - margin))
        near.append((np.abs(part - high) < margin) | (np.abs(part - low) < margin))
    return exact, near


def db(numerator, denominator):
    with np.errstate(divide="ignore", invalid="ignore"):
        return 10.0 * np.log10(numerator / denominator)


# FLOAT RANGE CUBE

def bfp_exponents(parts):
    """Group exponent over the last axis of integer parts, 9 when none fits."""
    high, low = parts.max(axis=-1), parts.min(axis=-1)
    exponent = np.full(high.shape, 9)
    for e in range(8, -1, -1):
        fits = (high < 127.5 * 2.0 ** e) & (low >= -128.5 * 2.0 ** e)
        exponent = np.where(fits, e, exponent)
    return exponent, high, low


def formats(bins, front, facts):
    """The cube conversion and BFP rounding applied to float bins [c][i][r].

    Returns the rounded values and the variance (complex) of the model's
    values about them. A front-end error of deviation s per component moves
    a value across a rounding step q with a probability of about
    s sqrt(2 / pi) / q, so the variance grows by s sqrt(2 / pi) q."""
    spread = np.sqrt(2.0 / np.pi)
    deviation = np.sqrt(front / 2.0)[:, None, :]
    rounded = saturate(np.floor(bins.real + 0.5) + 1j * np.floor(bins.imag + 0.5))
    before = deviation ** 2 + deviation * spread

    # Exponent per group, with the margin of the decision in cube LSBs
    parts = np.concatenate([rounded.real, rounded.imag], axis=-1)
    exponent, high, low = bfp_exponents(parts)
    beyond = exponent > 8
    exponent = np.minimum(exponent, 8)
    step = 2.0 ** exponent
    margin = np.minimum(127.5 * step - high, low + 128.5 * step)

    # A group beyond the range at exponent 8 keeps exponent 8 whatever its error
    margin = np.where(beyond, np.inf, margin)
    below = np.where(exponent > 0, np.maximum(high - 63.75 * step, -64.25 * step - low), np.inf)
    unsure = np.minimum(margin, below) < 4.0 * np.sqrt(before.max(axis=-1)) + 1.0

    half = np.where(exponent > 0, step / 2.0, 0.0)[:, :, None]
    divisor = step[:, :, None]
    mantissa = np.floor((rounded.real + half) / divisor) + 1j * np.floor((rounded.imag + half) / divisor)
    facts["clipped"]["BFP encoder"] += clipped(np.where(exponent[:, :, None] > 0, mantissa, 0), -128, 127)
    quantized = np.where(exponent[:, :, None] > 0, saturate(mantissa, -128, 127) * step[:, :, None], rounded)
    flips = np.where(exponent[:, :, None] > 0, np.sqrt(before) * spread * step[:, :, None], 0.0)
    variance = 2.0 * (before + flips)

    # A group whose exponent may differ takes the white error of the larger step
    white = (4.0 * step ** 2 / 6.0)[:, :, None]
    variance = np.where(unsure[:, :, None], np.maximum(variance, white), variance)
    return quantized, variance


def range_cube(config, chirps, segments, facts):
    """Float range bins u[t][k][i][r] of one frame, the same bins through
    the specification's roundings, the variance of the model's values about
    those and a bound on the mean that the rounding leaves in I and in Q,
    in cube LSBs. Both paths saturate where the specification does."""
    slots, loops, points = config.num_slots, config.chirps_per_slot, config.fft_size
    stages = {1: 0, 2: 1, 4: 2}[config.decimation]
    length = points * config.decimation
    for chirp in chirps:
        if chirp["window_len"] != length:
            raise ValueError(f"chirp {chirp['index']}: window of {chirp['window_len']} cycles, {length} expected")
    pins = np.stack([cf.window_samples(segments, chirp["window"], length) for chirp in chirps])
    x = 4.0 * pins
    if config.dc_mode == 1:
        x = x - np.array([config.dc_offset(lane) for lane in range(cf.LANES)])[None, None, :]
        facts["clipped"]["DC removal"] += clipped(x)
        x = saturate(x)

    # Halfband outputs. The hardware's input to a stage differs from the
    # float one by the earlier roundings, so an output this close to a
    # limit may or may not clip there.
    taps = halfband_taps()
    reach = 0.0
    for _ in range(stages):
        x = signal.lfilter(taps, 1.0, x, axis=1)[:, 1::2, :]
        reach = reach * np.sum(np.abs(taps)) + 0.5
        facts["clipped"]["halfband"] += clipped(x)
        facts["front near"] += int(sum(np.count_nonzero(near) for near in clip_classes(x, reach)[1]))
        x = saturate(x)

    weights = np.ones(points)
    if config.window_en:
        weights = np.minimum(config.window[:points], 32768) / 32768.0
    spectrum = np.fft.fft(x * weights[None, :, None], axis=1)
    first, count = config.first_bin, config.bin_count
    scaled = spectrum / 2.0 ** config.range_shift
    bins = scaled[:, first:first + count, :]
    facts["clipped"]["cube conversion"] += clipped(bins)

    # Before the cube conversion: halfband output rounding through the
    # window, window rounding and the core's error against the lane's energy
    energy = np.sum(np.abs(spectrum) ** 2, axis=1)
    front = stages / 6.0 * np.sum(weights ** 2) + (points / 6.0 if config.window_en else 0.0)
    front = (front + energy * 10.0 ** (-CORE_SQNR_DB / 10.0) / points) / 4.0 ** config.range_shift
    quantized, variance = formats(bins, front, facts)

    # Cube conversion and BFP encoder. A component of 32,640 or more (or
    # -32,641 or less) decodes to exactly 32,512 (or -32,768) at exponent 8,
    # so where the front-end error cannot bring it back it carries no error.
    margin = SIGMAS * np.sqrt(front / 2.0)[:, None, :] + 1.0
    exact, _ = clip_classes(bins, margin, -32640.5, 32640.0)
    variance = variance / 2.0 * (2.0 - exact[0] - exact[1])
    facts["exact"]["cube"] += int(np.count_nonzero(exact[0]) + np.count_nonzero(exact[1]))

    # The cube conversion rounds half up after dropping k bits, a mean error
    # of 2^-(k+1) per component that is the same in every chirp. Bins k and
    # k + N/2 share an exponent that leaves their larger component at 2^15
    # or more, so 2^-k is at most that component over 2^15.
    component = np.maximum(np.abs(scaled.real), np.abs(scaled.imag))
    pair = np.maximum(component, np.roll(component, points // 2, axis=1))[:, first:first + count, :]
    drift = np.minimum(0.25, pair / 2.0 ** 16)
    drift = np.where(exact[0], 0.0, drift) + 1j * np.where(exact[1], 0.0, drift)

    # Cube order [t][k][i][r]
    shape = (slots, loops, count, cf.LANES)
    bins = saturate(saturate(bins), high=BFP_HIGH)
    cube, rounded = np.zeros(shape, dtype=complex), np.zeros(shape, dtype=complex)
    spread, mean = np.zeros(shape), np.zeros(shape, dtype=complex)
    for n, chirp in enumerate(chirps):
        where = (chirp["slot"], chirp["loop"])
        cube[where], rounded[where], spread[where], mean[where] = bins[n], quantized[n], variance[n], drift[n]
    return cube, rounded, spread, mean


class FloatMap:
    """Float RD map P[i][d], the same through the roundings of the cube,
    and, in map LSBs, the standard deviation of the model's map about the
    latter, its expected offset and a bound on the rest."""

    def __init__(self, config, cube, rounded, spread, mean, facts):
        loops = cube.shape[1]
        weights = np.ones(loops)
        if config.doppler_window_en:
            weights = np.minimum(config.doppler_window[:loops], 32768) / 32768.0
        scale = 2.0 ** config.doppler_shift
        nci = 2.0 ** config.nci_shift
        window = weights[None, :, None, None]
        z = np.fft.fft(cube * window, axis=1) / scale
        facts["clipped"]["Doppler scale"] += clipped(z)
        z = saturate(z)
        zq = np.fft.fft(rounded * window, axis=1) / scale

        # Per Doppler value of a channel: the input errors through the
        # window and transform, the window rounding, the core, and the
        # rounding of z with the square of its mean
        s = (np.sum(window ** 2 * spread, axis=1) + (loops / 6.0 if config.doppler_window_en else 0.0)) / scale ** 2
        s = s + np.sum(np.abs(zq) ** 2, axis=1) * 10.0 ** (-CORE_SQNR_DB / 10.0) / loops + 1.0 / 6.0 + 1.0 / 8.0

        # The mean error of the range values adds up over the loops, so it
        # reaches the Doppler bins of the window's own spectrum around zero
        drift = np.abs(np.fft.fft(mean * window, axis=1)) / scale

        # Doppler scale saturation on I and Q. A component beyond the limit
        # by more than its error is exactly the limit, and one closer than
        # that leaves its cell out of the comparison.
        half = np.broadcast_to((s / 2.0)[:, None, :, :], zq.shape)
        exact, near = clip_classes(zq, SIGMAS * np.sqrt(half) + drift + 0.5)
        zq = saturate(zq)
        variance_i, variance_q = np.where(exact[0], 0.0, half), np.where(exact[1], 0.0, half)
        drift = np.where(exact[0] & exact[1], 0.0, drift)
        facts["exact"]["Doppler"] += int(np.count_nonzero(exact[0]) + np.count_nonzero(exact[1]))
        facts["near"]["Doppler"] += int(np.count_nonzero(near[0]) + np.count_nonzero(near[1]))

        variance = np.sum(4.0 * (zq.real ** 2 * variance_i + zq.imag ** 2 * variance_q)
                          + (variance_i + variance_q) ** 2, axis=(0, 3)).T
        self.sigma = np.sqrt(variance) / nci
        self.offset = np.sum(variance_i + variance_q, axis=(0, 3)).T / nci

        # The floor of A >> NCI_SHIFT adds one LSB
        self.bound = np.sum(2.0 * np.abs(zq) * drift + drift ** 2, axis=(0, 3)).T / nci + 1.0
        self.power = np.minimum(np.sum(np.abs(z) ** 2, axis=(0, 3)).T / nci, MAP_MAX)
        free = np.sum(np.abs(zq) ** 2, axis=(0, 3)).T / nci
        self.rounded = np.minimum(free, MAP_MAX)

        # NCI clamp. A cell whose model value is at least 2^24 - 1 whatever
        # its error is exact, and one that may or may not clamp is left out.
        reach = self.tolerance
        self.exact = free - reach >= MAP_MAX + 1.0
        self.near = ~self.exact & (free + reach >= MAP_MAX + 1.0)
        for name in ("sigma", "offset", "bound"):
            setattr(self, name, np.where(self.exact, 0.0, getattr(self, name)))
        facts["exact"]["map"] += int(np.count_nonzero(self.exact))
        facts["near"]["map"] += int(np.count_nonzero(self.near))
        self.near |= np.any(near[0] | near[1], axis=(0, 3)).T
        if facts["front near"]:
            self.near[:] = True

    @property
    def tolerance(self):
        return SIGMAS * self.sigma + self.offset + self.bound


# CFAR BY SCIPY.NDIMAGE

def side_kernels(guard, train, lead_weights, lag_weights):
    centre = guard + train
    lead = np.zeros(2 * centre + 1)
    lag = np.zeros(2 * centre + 1)
    for j in range(1, train + 1):
        lead[centre + guard + j] = lead_weights[j - 1]
        lag[centre - guard - j] = lag_weights[j - 1]
    return lead, lag


def combine(mode, lead, lag, lead_tolerance, lag_tolerance):
    if mode == 1:
        return lead + lag, lead_tolerance + lag_tolerance
    if mode == 2:
        return np.maximum(lead, lag), np.maximum(lead_tolerance, lag_tolerance)
    return np.minimum(lead, lag), np.maximum(lead_tolerance, lag_tolerance)


def side_sum(values, sigma, offset, kernel, axis, mode, floor):
    """Weighted side sum with its tolerance: the per-cell random parts add
    as variances, the bias bounds and the floor of the hardware sum linearly."""
    total = ndimage.correlate1d(values, kernel, axis=axis, mode=mode)
    random = SIGMAS * np.sqrt(ndimage.correlate1d(sigma ** 2, kernel ** 2, axis=axis, mode=mode))
    bias = ndimage.correlate1d(offset, kernel, axis=axis, mode=mode)
    return total, random + bias + floor


def range_arm(config, power, sigma, offset):
    rows = power.shape[0]
    guard, train = config.range_guard, config.range_train
    weights = config.cfar_weight / 65536.0
    lead_kernel, lag_kernel = side_kernels(guard, train, weights[16:16 + train], weights[:train])
    lead, lead_tolerance = side_sum(power, sigma, offset, lead_kernel, 0, "constant", 1.0)
    lag, lag_tolerance = side_sum(power, sigma, offset, lag_kernel, 0, "constant", 1.0)

    # A side past the map takes the other side's value
    row = np.arange(rows)[:, None]
    lead_off = np.broadcast_to(row + guard + train > rows - 1, power.shape)
    lag_off = np.broadcast_to(row - guard - train < 0, power.shape)
    lead, lead_tolerance = np.where(lead_off, lag, lead), np.where(lead_off, lag_tolerance, lead_tolerance)
    lag, lag_tolerance = np.where(lag_off, lead, lag), np.where(lag_off, lead_tolerance, lag_tolerance)
    return combine(config.range_mode, lead, lag, lead_tolerance, lag_tolerance)


def doppler_arm(config, power, sigma, offset):
    guard, train = config.doppler_guard, config.doppler_train
    if config.doppler_mode == 4:
        footprint = np.zeros((1, 2 * (guard + train) + 1), dtype=bool)
        footprint[0, :train] = True
        footprint[0, -train:] = True
        estimate = ndimage.rank_filter(power, rank=config.os_rank - 1, footprint=footprint, mode="wrap")
        # A rank statistic moves by no more than the largest move of its inputs
        tolerance = SIGMAS * sigma + offset
        return estimate, ndimage.maximum_filter(tolerance, footprint=footprint, mode="wrap")
    lead_kernel, lag_kernel = side_kernels(guard, train, np.ones(train), np.ones(train))
    lead, lead_tolerance = side_sum(power, sigma, offset, lead_kernel, 1, "wrap", 0.0)
    lag, lag_tolerance = side_sum(power, sigma, offset, lag_kernel, 1, "wrap", 0.0)
    return combine(config.doppler_mode, lead, lag, lead_tolerance, lag_tolerance)


def neighbour_maxima(values):
    """Largest 3 x 3 neighbour earlier and later in scan order. Rows run
    from the top of the map down, and within a row the bin index decides,
    also across the Doppler wrap."""
    padded = np.pad(values, ((1, 1), (0, 0)), constant_values=-1.0)

    def pick(rows, columns):
        footprint = np.zeros((3, 3), dtype=bool)
        footprint[rows, columns] = True
        return ndimage.maximum_filter(padded, footprint=footprint, mode="wrap")[1:-1]

    above = pick(2, slice(None))
    below = pick(0, slice(None))
    left = pick(1, 0)
    right = pick(1, 2)
    first = np.zeros(values.shape, dtype=bool)
    first[:, 0] = True
    last = np.zeros(values.shape, dtype=bool)
    last[:, -1] = True
    earlier = np.maximum(above, np.maximum(np.where(first, -1.0, left), np.where(last, right, -1.0)))
    later = np.maximum(below, np.maximum(np.where(last, -1.0, right), np.where(first, left, -1.0)))
    return earlier, later


def reading_cells(config, marked):
    """Cells whose arms or 3 x 3 window read a marked cell, and the marked
    cells themselves."""
    values = marked.astype(np.float64)
    reach = marked.copy()
    if config.range_mode:
        ones = np.ones(config.range_train)
        lead, lag = side_kernels(config.range_guard, config.range_train, ones, ones)
        reach |= ndimage.correlate1d(values, lead + lag, axis=0, mode="constant") > 0
    if config.doppler_mode:
        ones = np.ones(config.doppler_train)
        lead, lag = side_kernels(config.doppler_guard, config.doppler_train, ones, ones)
        reach |= ndimage.correlate1d(values, lead + lag, axis=1, mode="wrap") > 0
    padded = np.pad(values, ((1, 1), (0, 0)))
    reach |= ndimage.maximum_filter(padded, size=3, mode="wrap")[1:-1] > 0
    return reach


class Criterion:
    def __init__(self, name, passed, near, margin_db, band_db):
        self.name = name
        self.passed = passed
        self.near = near
        self.margin_db = margin_db
        self.band_db = band_db


def outcomes(config, power):
    """Pass of every criterion and the difference of every arm test on a
    map, in float arithmetic, in the order of float_cfar."""
    zero = np.zeros(power.shape)
    passes, differences = [], []
    arms = ((config.range_mode, config.range_scale, range_arm),
            (config.doppler_mode, config.doppler_scale, doppler_arm))
    for mode, scale, arm in arms:
        if mode:
            difference = 256.0 * power - scale * arm(config, power, zero, zero)[0]
            passes.append(difference > 0)
            differences.append(difference)
    earlier, later = neighbour_maxima(power)
    passes.append((power > earlier) & (power >= later))
    return passes, differences


def float_cfar(config, levels):
    """Pass, margin and band of every criterion on the float map. The band
    of a criterion is the move that the roundings of the cube give its
    difference, plus the tolerance of the rest."""
    power, rounded, sigma = levels.power, levels.rounded, levels.sigma
    offset = levels.offset + levels.bound
    tolerance = levels.tolerance
    criteria = []
    arms = ((config.range_mode, config.range_scale, range_arm, "range arm"),
            (config.doppler_mode, config.doppler_scale, doppler_arm, "Doppler arm"))
    for mode, scale, arm, name in arms:
        if not mode:
            continue
        estimate, _ = arm(config, power, sigma, offset)
        moved, estimate_tolerance = arm(config, rounded, sigma, offset)
        difference = 256.0 * power - scale * estimate
        shift = difference - (256.0 * rounded - scale * moved)
        allowed = np.abs(shift) + 256.0 * tolerance + scale * estimate_tolerance
        threshold = scale * estimate
        criteria.append(Criterion(name, difference > 0, np.abs(difference) <= allowed,
                                  db(256.0 * power, threshold), db(threshold + allowed, threshold)))

    # 3 x 3 local maximum with the scan-order tie rule
    earlier, later = neighbour_maxima(power)
    largest = np.maximum(earlier, later)
    shift = (power - largest) - (rounded - np.maximum(*neighbour_maxima(rounded)))
    footprint = np.ones((3, 3), dtype=bool)
    footprint[1, 1] = False
    padded = np.pad(tolerance, ((1, 1), (0, 0)), constant_values=0.0)
    neighbour_tolerance = ndimage.maximum_filter(padded, footprint=footprint, mode="wrap")[1:-1]
    allowed = np.abs(shift) + tolerance + neighbour_tolerance
    criteria.append(Criterion("local maximum", (power > earlier) & (power >= later),
                              np.abs(power - largest) <= allowed, db(power, largest),
                              db(largest + allowed, largest)))
    return criteria


# MODEL LIST

def model_cells(entry, config):
    """(row, bin) of every kept record, in list order."""
    cells = []
    for record in entry["list"]:
        range_bin, doppler_bin = struct.unpack_from("<HH", record)
        power = int.from_bytes(record[4:7], "little")
        cells.append((range_bin - config.first_bin, doppler_bin, power))
    return cells


# ONE FRAME

def check_frame(config, chirps, segments, entry, options, totals):
    where = f"frame {entry['frame']}"
    rows, bins = entry["rows"], entry["bins"]
    failures = []
    if (rows, bins, entry["slots"]) != (config.bin_count, config.chirps_per_slot, config.num_slots):
        return [f"{where}: export sizes {rows} x {bins} x {entry['slots']} differ from the configuration"]
    status = entry["header"][15]
    if status & 0x2:
        return [f"{where}: chirp overrun, whose zeroed chirps the float chain does not model"]
    ours = sorted((chirp for chirp in chirps if chirp["frame"] == entry["frame"]),
                  key=lambda chirp: (chirp["loop"], chirp["slot"]))
    if len(ours) != config.num_slots * config.chirps_per_slot:
        return [f"{where}: {len(ours)} chirps in the schedule, {config.num_slots * config.chirps_per_slot} expected"]

    facts = {"clipped": dict.fromkeys(("DC removal", "halfband", "cube conversion", "BFP encoder", "Doppler scale"), 0),
             "exact": dict.fromkeys(("cube", "Doppler", "map"), 0), "near": dict.fromkeys(("Doppler", "map"), 0),
             "front near": 0}
    levels = FloatMap(config, *range_cube(config, ours, segments, facts), facts)
    power = levels.power

    # Saturation
    excluded = reading_cells(config, levels.near)
    share = np.count_nonzero(excluded) / excluded.size
    if any(facts["clipped"].values()) or facts["exact"]["map"] or facts["near"]["map"]:
        text = ", ".join(f"{count} at the {name}" for name, count in facts["clipped"].items() if count)
        print(f"  {where}: float I or Q values clipped: {text or 'none'}; exactly at the limit: "
              f"{facts['exact']['cube']} cube and {facts['exact']['Doppler']} Doppler values, "
              f"{facts['exact']['map']} map cells; near the limit: {facts['front near']} halfband and "
              f"{facts['near']['Doppler']} Doppler values, {facts['near']['map']} map cells; "
              f"{int(np.count_nonzero(levels.near))} map cells and {int(np.count_nonzero(excluded))} decisions "
              f"left out ({100.0 * share:.2f} %)")
    if share > EXCLUDED_SHARE:
        failures.append(f"{where}: {int(np.count_nonzero(excluded))} decisions read a value near a saturation "
                        f"limit, more than {100.0 * EXCLUDED_SHARE:g} % of the map")

    # Power relation, cell by cell
    model = entry["map"].astype(np.float64)
    strong = power >= LOW_CELL
    ratio = db(model[strong], power[strong])
    ratio = ratio[np.isfinite(ratio)]
    if ratio.size:
        print(f"  {where}: P model / P float over {ratio.size} of {power.size} cells above {LOW_CELL:g} LSB: "
              f"mean {np.mean(ratio):+.4f} dB, standard deviation {np.std(ratio):.4f} dB, 0.1 to 99.9 % "
              f"{np.percentile(ratio, 0.1):+.4f} to {np.percentile(ratio, 99.9):+.4f} dB")

    # Against the float map through the cube's roundings. The floor of P is
    # taken as uniform, half an LSB low on average, and the cells near zero
    # Doppler whose mean error bound exceeds one LSB are left out of the rms.
    error = model - levels.rounded
    outside_map = int(np.count_nonzero((np.abs(error) > levels.tolerance) & ~levels.near))
    plain = (levels.bound < 2.0) & ~levels.near & ~levels.exact
    normalized = ((error - levels.offset + 0.5) / np.sqrt(levels.sigma ** 2 + 1.0 / 12.0))[plain]
    print(f"  {where}: P model less P rounded float less the expected offset, over the predicted deviation, "
          f"{normalized.size} cells: rms {np.sqrt(np.mean(normalized ** 2)):.3f}, largest "
          f"{np.max(np.abs(normalized)):.2f}; {outside_map} of the other cells outside {SIGMAS:g} deviations plus the "
          "offset and bias bound")
    if outside_map:
        failures.append(f"{where}: {outside_map} map cells differ from the rounded float map by more than their "
                        "tolerance")

    # CFAR and local maximum in float
    criteria = float_cfar(config, levels)
    detected = np.logical_and.reduce([criterion.passed for criterion in criteria])
    arms = [criterion for criterion in criteria if criterion.name != "local maximum"]
    for criterion in arms:
        close = np.abs(criterion.margin_db) <= NEAR_DB
        if np.any(close):
            print(f"  {where}: {criterion.name} band over {int(np.count_nonzero(close))} cells within {NEAR_DB:g} dB "
                  f"of the threshold: median {np.median(criterion.band_db[close]):.3f} dB, "
                  f"largest {np.max(criterion.band_db[close]):.3f} dB")

    # Scan order: rows from R - 1 down, bins up. The kept list holds the
    # tail of the detections from its first record on.
    cells = model_cells(entry, config)
    for row, doppler, value in cells:
        if not (0 <= row < rows and 0 <= doppler < bins):
            failures.append(f"{where}: listed cell ({row}, {doppler}) lies outside the map")
            return failures
        if value != int(entry["map"][row, doppler]):
            failures.append(f"{where}: listed power {value} at ({row}, {doppler}) differs from the exported map")
    position = (rows - 1 - np.arange(rows))[:, None] * bins + np.arange(bins)[None, :]
    region = ~excluded
    if entry["found"] > len(cells):
        if not cells:
            failures.append(f"{where}: {entry['found']} found and none kept")
            return failures
        start = (rows - 1 - cells[0][0]) * bins + cells[0][1]
        region &= position >= start
    listed = np.zeros(power.shape, dtype=bool)
    for row, doppler, _ in cells:
        listed[row, doppler] = True

    # A detection may turn into none when one criterion lies within its
    # band, and a cell that fails may pass when every failing one does
    some_near = np.logical_or.reduce([criterion.near for criterion in criteria])
    failing_near = np.logical_and.reduce([criterion.near | criterion.passed for criterion in criteria])
    unsure = np.where(detected, some_near, failing_near)

    # The model's own map tells which criteria decided its outcome. Every
    # criterion whose outcome differs from float must lie within its band.
    # With none differing, the floors of the hardware's side sums decide,
    # which moves an arm's difference by less than two LSBs of the estimate.
    passes, differences = outcomes(config, model)
    scales = [scale for mode, scale in ((config.range_mode, config.range_scale),
                                        (config.doppler_mode, config.doppler_scale)) if mode]
    differ = region & (listed != detected)
    inside = outside = 0
    for row, doppler in zip(*np.nonzero(differ)):
        float_yes = bool(detected[row, doppler])
        flipped = [criterion for criterion, seen in zip(criteria, passes)
                   if criterion.passed[row, doppler] != seen[row, doppler]]
        if flipped:
            allowed = all(criterion.near[row, doppler] for criterion in flipped)
        else:
            allowed = any(abs(difference[row, doppler]) <= 2.0 * scale
                          for difference, scale in zip(differences, scales))
        inside += allowed
        outside += not allowed
        text = ", ".join(f"{criterion.name} {criterion.margin_db[row, doppler]:+.3f} dB "
                         f"(band {criterion.band_db[row, doppler]:.3f} dB)" for criterion in criteria)
        print(f"  {where}: cell ({config.first_bin + row}, {doppler}) listed by the model "
              f"{'no' if float_yes else 'yes'}, float {'yes' if float_yes else 'no'}, "
              f"{'inside' if allowed else 'OUTSIDE'} the band: {text}")
    compared = int(np.count_nonzero(region))
    float_count = int(np.count_nonzero(detected & region))
    model_count = int(np.count_nonzero(listed & region))
    print(f"  {where}: {compared} cells compared, {float_count} float detections, {model_count} model detections, "
          f"{int(np.count_nonzero(unsure & region))} decisions within the band, differences {inside} inside and "
          f"{outside} outside the band (model found {entry['found']}, kept {len(cells)}, float found "
          f"{int(np.count_nonzero(detected))}, {int(np.count_nonzero(excluded))} left out)")
    if outside:
        failures.append(f"{where}: {outside} detections differ from float outside the quantization band")
    for name, value in (("compared", compared), ("float", float_count), ("model", model_count), ("inside", inside),
                        ("outside", outside), ("excluded", int(np.count_nonzero(excluded)))):
        totals[name] += value
    if options.expect_detections is not None and entry["found"] != options.expect_detections:
        failures.append(f"{where}: the model found {entry['found']}, the scene expects {options.expect_detections}")
    for text in filter(None, options.expect_cells.split(",")):
        range_bin, doppler = (int(value) for value in text.split(":"))
        row = range_bin - config.first_bin
        seen = 0 <= row < rows and 0 <= doppler < bins and bool(listed[row, doppler] and detected[row, doppler])
        print(f"  {where}: range bin {range_bin}, Doppler bin {doppler} listed and detected in float: "
              f"{'yes' if seen else 'no'}")
        if not seen:
            failures.append(f"{where}: range bin {range_bin}, Doppler bin {doppler} not both listed and detected")
    return failures


# SELF-TEST

def loop_cfar(config, power):
    """Estimates and local maxima cell by cell, straight from the rules."""
    rows, bins = power.shape
    lead_weights, lag_weights = config.cfar_weight[16:32] / 65536.0, config.cfar_weight[:16] / 65536.0
    gr, tr, gd, td = config.range_guard, config.range_train, config.doppler_guard, config.doppler_train
    range_estimate, doppler_estimate = np.zeros(power.shape), np.zeros(power.shape)
    peak = np.zeros(power.shape, dtype=bool)

    def combine_one(mode, lead, lag):
        return lead + lag if mode == 1 else max(lead, lag) if mode == 2 else min(lead, lag)

    for i in range(rows):
        for d in range(bins):
            lead_off, lag_off = i + gr + tr > rows - 1, i - gr - tr < 0
            lead = 0.0 if lead_off else sum(lead_weights[j - 1] * power[i + gr + j, d] for j in range(1, tr + 1))
            lag = 0.0 if lag_off else sum(lag_weights[j - 1] * power[i - gr - j, d] for j in range(1, tr + 1))
            lead, lag = (lag if lead_off else lead), (lead if lag_off else lag)
            range_estimate[i, d] = combine_one(config.range_mode, lead, lag)
            ahead = [power[i, (d + gd + j) % bins] for j in range(1, td + 1)]
            behind = [power[i, (d - gd - j) % bins] for j in range(1, td + 1)]
            doppler_estimate[i, d] = (sorted(ahead + behind)[config.os_rank - 1] if config.doppler_mode == 4
                                      else combine_one(config.doppler_mode, sum(ahead), sum(behind)))
            peak[i, d] = True
            for r in (i - 1, i, i + 1):
                for b in ((d - 1) % bins, d, (d + 1) % bins):
                    if 0 <= r < rows and (r, b) != (i, d):
                        earlier = r > i or (r == i and b < d)
                        if power[r, b] >= power[i, d] if earlier else power[r, b] > power[i, d]:
                            peak[i, d] = False
    return range_estimate, doppler_estimate, peak


def self_test(trials):
    """The ndimage filters against the loop on random maps, half of them
    with few levels so that ties are common."""
    generator = np.random.default_rng(2024)
    failures = []

    class Settings:
        pass

    for trial in range(trials):
        config = Settings()
        config.range_mode, config.doppler_mode = int(generator.integers(1, 4)), int(generator.integers(1, 5))
        config.range_guard, config.range_train = int(generator.integers(0, 4)), int(generator.integers(1, 6))
        config.doppler_guard, config.doppler_train = int(generator.integers(0, 3)), int(generator.integers(1, 4))
        config.os_rank = int(generator.integers(1, 2 * config.doppler_train + 1))
        config.cfar_weight = generator.integers(0, 65536, 32).astype(np.float64)
        rows = int(generator.integers(2 * (config.range_guard + config.range_train) + 1, 40))
        shape = (rows, 16)
        power = generator.integers(0, 4, shape).astype(np.float64) if trial % 2 else generator.random(shape) * 100
        zero = np.zeros(shape)
        range_estimate, doppler_estimate, peak = loop_cfar(config, power)
        earlier, later = neighbour_maxima(power)
        if not np.allclose(range_arm(config, power, zero, zero)[0], range_estimate):
            failures.append(f"trial {trial}: range arm differs from the loop")
        if not np.allclose(doppler_arm(config, power, zero, zero)[0], doppler_estimate):
            failures.append(f"trial {trial}: Doppler arm differs from the loop")
        if not np.array_equal((power > earlier) & (power >= later), peak):
            failures.append(f"trial {trial}: local maxima differ from the loop")
    print(f"check_cfar_float: {trials} random maps, ndimage filters against the rules cell by cell")
    return failures + clip_self_test(generator)


def bfp_decode(group):
    """Encoder and decoder of the datapath note on one group of integers."""
    exponent = 8
    for e in range(9):
        scaled = group if e == 0 else np.floor((group + 2.0 ** (e - 1)) / 2.0 ** e)
        if np.all((scaled >= -128) & (scaled <= 127)):
            exponent = e
            break
    if exponent == 0:
        return group
    return np.clip(np.floor((group + 2.0 ** (exponent - 1)) / 2.0 ** exponent), -128, 127) * 2.0 ** exponent


def clip_self_test(generator):
    """Saturation of the float chain against its integer rules."""
    failures = []

    # I and Q apart
    values = np.array([40000 - 50000j, 40000 + 100j, -100 - 32769j, 5 + 5j])
    if not np.array_equal(saturate(values), np.array([32767 - 32768j, 32767 + 100j, -100 - 32768j, 5 + 5j])):
        failures.append("clipping: saturate does not clip I and Q separately")

    # Classes against a rounded and saturated value with a random error
    deviation = 3.0
    reference = generator.uniform(32700, 32840, 20000) * generator.choice([-1.0, 1.0], 20000)
    reference = reference + 1j * generator.uniform(-40000, 40000, 20000)
    error = generator.normal(0.0, deviation, reference.shape) + 1j * generator.normal(0.0, deviation, reference.shape)
    hardware = saturate(np.floor((reference + error).real + 0.5) + 1j * np.floor((reference + error).imag + 0.5))
    exact, near = clip_classes(reference, SIGMAS * deviation + 0.5)
    for part, hard, free, wrong in ((0, hardware.real, reference.real, error.real),
                                    (1, hardware.imag, reference.imag, error.imag)):
        limit = np.where(free > 0, HIGH16, LOW16)
        plain = ~exact[part] & ~near[part]
        if np.any(exact[part] & (hard != limit)) or np.any(plain & (hard != np.floor(free + wrong + 0.5))):
            failures.append("clipping: a component classed exact or unclipped is not")
        if np.any(np.abs(hard - np.clip(free, LOW16, HIGH16)) > np.abs(wrong) + 0.5):
            failures.append("clipping: a clipped error exceeds the error before the clip")
        if not (np.any(exact[part]) and np.any(near[part]) and np.any(plain)):
            failures.append("clipping: the random values miss a class")

    # BFP groups beyond 16 bits
    class Settings:
        pass

    facts = {"clipped": dict.fromkeys(("BFP encoder",), 0)}
    bins = generator.uniform(-40000, 40000, (64, 1, 16)) + 1j * generator.uniform(-40000, 40000, (64, 1, 16))
    bins[::2] *= generator.uniform(0.0, 0.01, (32, 1, 16))
    quantized, variance = formats(bins, np.zeros((64, 16)), facts)
    rounded = saturate(np.floor(bins.real + 0.5) + 1j * np.floor(bins.imag + 0.5))
    beyond = np.any((np.abs(rounded.real) > 32640.5) | (np.abs(rounded.imag) > 32640.5), axis=-1)
    if np.any(variance[beyond] != 0.0):
        failures.append("clipping: a group beyond the range at exponent 8 without error takes a rounding error")
    for group, got in zip(rounded[:, 0, :], quantized[:, 0, :]):
        parts = np.concatenate([group.real, group.imag])
        if not np.array_equal(np.concatenate([got.real, got.imag]), bfp_decode(parts)):
            failures.append("clipping: BFP rounding of a group differs from the encoder")
            break
    exact, _ = clip_classes(bins, 1.0, -32640.5, 32640.0)
    limit = np.where(bins.real > 0, BFP_HIGH, LOW16)
    if np.any(exact[0] & (quantized.real != limit)) or not facts["clipped"]["BFP encoder"]:
        failures.append("clipping: a BFP component classed exact does not decode to the limit")

    # Doppler scale and NCI clamp on a map of three rows. Row 0 clips I and
    # keeps Q, row 1 sums to 2^24 and row 2 is clamped whatever its error.
    config = Settings()
    config.doppler_window_en, config.doppler_shift, config.nci_shift = False, 0, 8
    cube = np.zeros((1, 8, 3, 16), dtype=complex)
    cube[0, :, 0, 0] = 20000 + 100j
    cube[0, :, 1, :] = 2048
    cube[0, :, 2, :] = 20000
    facts = {"clipped": {"Doppler scale": 0}, "exact": dict.fromkeys(("Doppler", "map"), 0),
             "near": dict.fromkeys(("Doppler", "map"), 0), "front near": 0}
    levels = FloatMap(config, cube, cube, np.ones(cube.shape), np.zeros(cube.shape, dtype=complex), facts)
    expected = (32767.0 ** 2 + 800.0 ** 2) / 256.0
    if not np.allclose([levels.rounded[0, 0], levels.power[0, 0]], expected, rtol=1e-12, atol=0.0):
        failures.append("clipping: the Doppler value of row 0 is not I clipped with Q kept")
    if not levels.near[1, 0] or levels.exact[1, 0]:
        failures.append("clipping: the map cell at 2^24 is not left out")
    if not levels.exact[2, 0] or levels.rounded[2, 0] != MAP_MAX or levels.tolerance[2, 0] != 0.0:
        failures.append("clipping: the clamped map cell is not exact")
    if levels.near[0].any() or levels.near[2].any() or facts["exact"]["Doppler"] != 17:
        failures.append("clipping: the Doppler values are not classed as expected")
    print("check_cfar_float: saturation of I and Q, classes against rounded values with errors, BFP groups beyond "
          "16 bits, Doppler scale and NCI clamp on a three-row map")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config")
    parser.add_argument("--schedule")
    parser.add_argument("--samples", help="CTGADC01 samples of the scene")
    parser.add_argument("--backend", help="CTGBEF01 export")
    parser.add_argument("--expect-detections", type=int, help="detections the model must find")
    parser.add_argument("--expect-cells", default="", help="RANGE_BIN:DOPPLER_BIN,... listed and detected in float")
    parser.add_argument("--self-test", type=int, metavar="MAPS", help="only compare the filters with the loop")
    options = parser.parse_args()
    if options.self_test is None and None in (options.config, options.schedule, options.samples, options.backend):
        parser.error("--config, --schedule, --samples and --backend are required")

    if options.self_test is not None:
        failures = self_test(options.self_test)
        for text in failures[:20]:
            print("FAIL " + text)
        failed = 1 if failures or options.self_test < 1 else 0
        print(f"check_cfar_float: {1 - failed} passed, {failed} failed")
        return failed

    failures = []
    totals = dict.fromkeys(("compared", "float", "model", "inside", "outside", "excluded"), 0)
    try:
        config = cf.Config(options.config, strict=True)
        chirps = cf.read_schedule(options.schedule, strict=True)
        segments = cf.read_segments(options.samples)
        entries = cf.read_backend(options.backend)
        if config.dc_mode == 2:
            raise ValueError("DC_MODE 2 (estimate) is not modelled by the float chain")
        if config.ifm_enable:
            raise ValueError("interference mitigation is on, and the float chain has no blanking")
        if not entries:
            raise ValueError("no back-end frame in the export")
        for entry in entries:
            failures += check_frame(config, chirps, segments, entry, options, totals)
    except (OSError, ValueError, KeyError, IndexError, struct.error) as error:
        failures.append(f"cannot run: {error}")
    print(f"check_cfar_float: {totals['compared']} cells compared, {totals['float']} float and {totals['model']} "
          f"model detections, {totals['inside']} differences inside and {totals['outside']} outside the band, "
          f"{totals['excluded']} left out near a saturation limit")
    for text in failures[:20]:
        print("FAIL " + text)
    failed = 1 if failures else 0
    print(f"check_cfar_float: {1 - failed} passed, {failed} failed")
    return failed


if __name__ == "__main__":
    sys.exit(main())
