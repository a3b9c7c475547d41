#!/usr/bin/env python3
import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

SAMPLE_RATE = 56.25e6
CHIP_RATE = 1.023e6
ALPHA = math.sqrt(10.0 / 11.0)
BETA = math.sqrt(1.0 / 11.0)

INPUT_TYPE = np.dtype([
    ('raw_i', 'i1'), ('raw_q', 'i1'), ('fe_i', 'i1'), ('fe_q', 'i1'),
    ('gain', 'u1'), ('flags', 'u1'), ('parts', 'u1'), ('window', 'u1'),
])
BUS_TYPE = np.dtype([('i', 'i1'), ('q', 'i1'), ('flags', 'u1'), ('pad', 'u1'), ('gain', '<u2'), ('freq', '<i2'),
                     ('freq2', '<i2')])

# input record flags
FLAG_PULSE = 0x01
FLAG_EXCLUDE = 0x02

# bus record flags, IFM_STATUS [4:0] and the source
FLAG_OVERLOAD = 0x01
FLAG_DETECT1 = 0x02
FLAG_INSERT1 = 0x04
FLAG_DETECT2 = 0x08
FLAG_INSERT2 = 0x10
SOURCE_SHIFT = 5


# post-correlation SNR

def chip_sums(samples, parts, chips):
    """Sums of the wiped-off samples over each chip, one per subcarrier."""
    boc_a = 1.0 - 2.0 * (parts & 1)
    boc_b = 1.0 - 2.0 * ((parts >> 1) & 1)
    index = chips - chips[0]
    count = int(index[-1]) + 1
    sums = []
    for boc in (boc_a, boc_b):
        weighted = samples * boc
        sums.append(np.bincount(index, weights=weighted.real, minlength=count)
                    + 1j * np.bincount(index, weights=weighted.imag, minlength=count))
    return sums


def replica(parts):
    boc_a = 1.0 - 2.0 * (parts & 1)
    boc_b = 1.0 - 2.0 * ((parts >> 1) & 1)
    data = 1.0 - 2.0 * ((parts >> 2) & 1)
    pilot = 1.0 - 2.0 * ((parts >> 3) & 1)
    return (data * (ALPHA * boc_a + BETA * boc_b) - pilot * (ALPHA * boc_a - BETA * boc_b)) / math.sqrt(2.0)


def post_correlation_snr(samples, parts, chips, carrier):
    """SNR of one coherent correlation over all the samples given, in dB.

    The signal is the correlation with the true replica at the true code phase
    and carrier. The noise variance is the mean power of the correlations with
    random data and pilot chips on the same chip boundaries, subcarriers and
    carrier, taken as its exact mean over all such codes: the chip sums of the
    residual left after the signal is removed, weighted by the subcarrier
    powers. It therefore sees the same noise spectrum as the true replica, and
    has as many degrees of freedom as there are chips.
    """
    wiped = samples * np.conj(carrier)
    reference = replica(parts)
    signal = np.sum(wiped * reference)
    residual = wiped - reference * (signal / np.sum(reference * reference))
    sum_a, sum_b = chip_sums(residual, parts, chips)
    noise = ALPHA * ALPHA * np.sum(np.abs(sum_a) ** 2) + BETA * BETA * np.sum(np.abs(sum_b) ** 2)
    wanted = abs(signal) ** 2 - noise
    if wanted <= 0.0:
        return -math.inf
    return 10.0 * math.log10(wanted / noise)


def random_code_noise(samples, parts, chips, carrier, codes, seed):
    """Noise variance from correlations with random codes, to check the exact mean."""
    wiped = samples * np.conj(carrier)
    sum_a, sum_b = chip_sums(wiped, parts, chips)
    rng = np.random.default_rng(seed)
    power = 0.0
    batch = 128
    for first in range(0, codes, batch):
        rows = min(batch, codes - first)
        data = rng.integers(0, 2, size=(rows, sum_a.size), dtype=np.int8) * 2 - 1
        pilot = rng.integers(0, 2, size=(rows, sum_a.size), dtype=np.int8) * 2 - 1
        corr = (ALPHA * ((data - pilot).astype(np.float32) @ sum_a)
                + BETA * ((data + pilot).astype(np.float32) @ sum_b)) / math.sqrt(2.0)
        power += float(np.sum(np.abs(corr) ** 2))
    exact = ALPHA * ALPHA * np.sum(np.abs(sum_a) ** 2) + BETA * BETA * np.sum(np.abs(sum_b) ** 2)
    return power / codes, exact


# tone measurements

def tone_power(samples, phasor, block=16384):
    """Power of the component that follows the tone's phasor, bias removed.

    Also gives the floor below which that power cannot be told from 0: three
    standard deviations of the noise's share of the estimate.
    """
    blocks = samples.size // block
    if blocks == 0:
        raise ValueError('window shorter than one block')
    used = blocks * block
    products = (samples[:used] * np.conj(phasor[:used])).reshape(blocks, block)
    amplitudes = products.mean(axis=1)
    total = np.mean(np.abs(samples[:used]) ** 2)
    coherent = np.mean(np.abs(amplitudes) ** 2)
    spread = max(total - coherent, 0.0)
    floor = 3.0 * spread / block / math.sqrt(blocks)
    return max(coherent - spread / block, 0.0), floor


def tone_to_noise(samples, phasors):
    """Tone-to-noise ratio of each phasor and its floor, the noise being what no tone explains."""
    estimates = [tone_power(samples, phasor) for phasor in phasors]
    total = np.mean(np.abs(samples) ** 2)
    noise = total - sum(power for power, _ in estimates)
    return [(power / noise, floor / noise) for power, floor in estimates]


# floating-point model of the method

def read_fields(defs_path):
    """Bit fields of the settings vector, as dm_ifm_defs.vh gives them."""
    fields = {}
    for line in Path(defs_path).read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == '`define' and words[1].startswith('DM_IFM_CFG_'):
            name = words[1][len('DM_IFM_CFG_'):]
            if ':' in words[2]:
                high, low = words[2].split(':')
                fields[name] = (int(high), int(low))
            elif words[2].isdigit() and name not in ('W',):
                fields[name] = (int(words[2]), int(words[2]))
    return fields


def decode_settings(text, defs_path):
    value = int(text, 16)
    fields = read_fields(defs_path)
    settings = {name: (value >> low) & ((1 << (high - low + 1)) - 1) for name, (high, low) in fields.items()}
    notch_a = settings['NOTCH'] & 0xffffffff
    notch_b = settings['NOTCH'] >> 32
    settings['POLE'] = notch_a & 0xf
    settings['AVG'] = (notch_a >> 4) & 0xf
    settings['STEP_ACQ'] = (notch_a >> 8) & 0x1f
    settings['POLE_ACQ'] = (notch_a >> 13) & 0x7
    settings['STEP_TRK'] = (notch_a >> 16) & 0x1f
    settings['NOTCH_HOLD'] = (notch_a >> 24) & 0xff
    settings['NOTCH_SET'] = signed(notch_b & 0xffff, 16)
    settings['NOTCH_CLEAR'] = signed(notch_b >> 16, 16)
    return settings


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


RATIO_DB = 10.0 * math.log10(2.0) / 256.0


class FloatNotch:
    """One notch section in floating point, in the section's sample units.

    Both filters share a zero of exactly e^(j 2 pi theta). The ratio is the
    exact one in dB, the step uses the leading-one power of two of the input
    power, and the update reaches the filters three samples later, as in the
    section.
    """

    def __init__(self, settings):
        pole = min(settings['POLE'], 14)
        self.ra = 1.0 - 2.0 ** -pole if pole else 0.0
        self.rb = 1.0 - 2.0 ** -settings['POLE_ACQ'] if settings['POLE_ACQ'] else 0.0
        self.avg = 2.0 ** -settings['AVG']
        self.step_acq = settings['STEP_ACQ']
        self.step_trk = settings['STEP_TRK']
        self.hold = settings['NOTCH_HOLD'] * 1024
        self.set_db = settings['NOTCH_SET'] * RATIO_DB
        self.clear_db = settings['NOTCH_CLEAR'] * RATIO_DB
        self.warm_up = 2 ** (settings['AVG'] + 2)
        self.taken = 0
        self.theta = [0.0, 0.0, 0.0]
        self.wa = 0j
        self.wb = 0j
        self.pin = 0.0
        self.pout = 0.0
        self.detect = 0
        self.count = 0

    def step(self, x, blanked):
        theta = self.theta[0]
        q = complex(math.cos(2.0 * math.pi * theta), math.sin(2.0 * math.pi * theta))
        pa = q * self.wa
        pb = q * self.wb
        if blanked:
            ya = yb = 0j
            ea, eb = pa, pb
        else:
            ya = x - pa
            yb = x - pb
            ea = eb = x
        self.wa = ea - self.ra * ya
        self.wb = eb - self.rb * yb
        delta = 0.0
        if not blanked:
            tracking = self.detect
            self.pin += (x.real * x.real + x.imag * x.imag - self.pin) * self.avg
            self.pout += (yb.real * yb.real + yb.imag * yb.imag - self.pout) * self.avg
            ratio = 10.0 * math.log10(self.pin / self.pout) if self.pin > 0.0 and self.pout > 0.0 else 0.0
            self.taken = min(self.taken + 1, self.warm_up + 1)
            if not self.detect:
                if ratio >= self.set_db and self.taken > self.warm_up:
                    self.detect = 1
                    self.count = 0
            elif ratio < self.clear_db:
                if self.count == self.hold:
                    self.detect = 0
                    self.count = 0
                else:
                    self.count += 1
            else:
                self.count = 0
            y, p = (ya, pa) if tracking else (yb, pb)
            g = y.imag * p.real - y.real * p.imag
            exponent = math.frexp(self.pin)[1] - 1 if self.pin >= 1.0 else 0
            shift = exponent + (self.step_trk if tracking else self.step_acq)
            delta = min(max(g * 2.0 ** (-2 - shift), -2.0 ** -8), 2.0 ** -8)
        self.theta = self.theta[1:] + [(self.theta[-1] + delta) % 1.0]
        return ya, self.detect


def float_model(fe, window, settings):
    """Bus values of the method in floating point, in bus units, unrounded.

    fe is the DC-removed input (complex, bus units) and window the AGC
    window flags of dm_fe, for the overload rule.
    """
    count = fe.size
    mode = settings['BLANK_MODE']
    threshold = settings['THRESHOLD']
    mult = settings['MULT'] / 16.0
    mean_rate = 2.0 ** -settings['MEAN_SHIFT']
    pre = settings['PRE']
    post = settings['POST']
    ovl_set = settings['OVL_SET']
    ovl_clear = settings['OVL_CLEAR']
    ovl_hold = max(settings['OVL_HOLD'], 1)
    agc_window = 2 ** 12

    # input stage: hot decisions, running mean and overload
    power = (fe.real ** 2 + fe.imag ** 2).tolist()
    hot = [0] * count
    mean = 0.0
    post_count = 0
    would = 0
    blanked_in_window = 0
    overload = 0
    clear_run = 0
    windows = window.tolist()
    for n in range(count):
        level = threshold if mode == 1 else max(threshold, mult * mean)
        raw = mode in (1, 2) and power[n] >= level
        effective = raw and not overload
        excluded = post_count > 0
        if not excluded and not effective:
            mean += (power[n] - mean) * mean_rate
        post_count = post if effective else max(post_count - 1, 0)
        hot[n] = 1 if effective else 0
        if raw:
            blanked_in_window += 1
            would = pre + post
        elif would > 0:
            blanked_in_window += 1
            would -= 1
        if windows[n]:
            if not overload:
                if ovl_set and blanked_in_window * 256 > ovl_set * agc_window:
                    overload = 1
                    clear_run = 0
            else:
                clear_run = clear_run + 1 if blanked_in_window * 256 < ovl_clear * agc_window else 0
                if clear_run >= ovl_hold or not ovl_set:
                    overload = 0
                    clear_run = 0
            blanked_in_window = 0

    # blanking windows: j - PRE to j + POST around every effective hot sample
    marks = np.zeros(count + pre + post + 2, dtype=np.int64)
    starts = np.nonzero(np.array(hot))[0]
    np.add.at(marks, np.maximum(starts - pre, 0), 1)
    np.add.at(marks, starts + post + 1, -1)
    blanked = (np.cumsum(marks)[:count] > 0)
    blanked_list = blanked.tolist()

    # sections, source and gain
    first = FloatNotch(settings)
    second = FloatNotch(settings)
    notch_mode = settings['NOTCH_MODE']
    gain_mode = settings['GAIN_MODE']
    gain_threshold = settings['GAIN_THRESHOLD']
    gain_window = 2 ** min(max(settings['GAIN_WINDOW'], 4), 20)
    target = settings['GAIN_TARGET']
    hyst = settings['GAIN_HYST']
    automatic = 256.0
    window_samples = 0
    window_count = 0
    values = (fe * 256.0).tolist()
    out = [0j] * count
    for n in range(count):
        b = blanked_list[n]
        x = 0j if b else values[n]
        y1, d1 = first.step(x, b)
        y2, d2 = second.step(y1, b)
        source = {0: 0, 1: 1, 2: 2}.get(notch_mode, 2 if d2 else d1)
        value = (x, y1, y2)[source]
        if gain_mode == 1:
            gain = float(settings['GAIN_MANUAL'])
        elif gain_mode == 2:
            gain = automatic
        else:
            gain = 256.0
        z = value * gain / 65536.0
        out[n] = z
        if gain_mode != 2:
            automatic = gain
        if not b:
            window_count += (abs(z.real) >= gain_threshold) + (abs(z.imag) >= gain_threshold)
            window_samples += 1
            if window_samples >= gain_window:
                if window_count < target - hyst:
                    automatic *= 1.0 + 1.0 / 16.0
                elif window_count > target + hyst:
                    automatic *= 1.0 - 1.0 / 16.0
                window_samples = 0
                window_count = 0
    return np.array(out), blanked


# files written by the bench

def load_run(folder, prefix, count):
    folder = Path(folder)
    run = {}
    inputs = np.fromfile(folder / f'{prefix}_input.bin', dtype=INPUT_TYPE)
    bus = np.fromfile(folder / f'{prefix}_bus.bin', dtype=BUS_TYPE)
    if inputs.size < count or bus.size < count:
        raise ValueError(f'{prefix}: {inputs.size} input and {bus.size} bus samples, {count} expected')
    run['input'] = inputs[:count]
    run['fe'] = inputs['fe_i'][:count].astype(np.float64) + 1j * inputs['fe_q'][:count]
    run['bus'] = bus['i'][:count].astype(np.float64) + 1j * bus['q'][:count]
    run['bus_records'] = bus[:count]
    carrier = folder / f'{prefix}_carrier.bin'
    if carrier.is_file():
        run['carrier'] = np.fromfile(carrier, dtype=np.complex64)[:count].astype(np.complex128)
        run['chips'] = np.fromfile(folder / f'{prefix}_chips.bin', dtype=np.int64)[:count]
    for tone in (0, 1):
        path = folder / f'{prefix}_tone{tone}.bin'
        if path.is_file():
            run[f'tone{tone}'] = np.fromfile(path, dtype=np.complex64)[:count].astype(np.complex128)
    return run


# figures

DEFS = Path('rtl/dm_ifm_defs.vh')
MILLISECOND = int(round(1e-3 * SAMPLE_RATE))
TONE_SETTLE = 4 * MILLISECOND
SNR_SETTLE = 10 * MILLISECOND
PULSE_SETTLE = 2 * MILLISECOND

# half the 3 dB width of the acquisition notch at POLE_ACQ 3
TONE_MATCH_HZ = 1.1e6


class Figures:
    """Verdicts of one run, each under a key that dv/known_issues.list can name."""

    def __init__(self):
        self.missed = []

    @property
    def failed(self):
        return bool(self.missed)

    def report(self, key, name, measured, target, passed, unit=''):
        verdict = 'PASS' if passed else 'FAIL'
        unit = f' {unit}' if unit else ''
        print(f'FIGURE {key} ({name}): measured {measured}{unit}, target {target}{unit}: {verdict}', flush=True)
        if not passed:
            self.missed.append(key)

    def result(self):
        print(f"RESULT FAIL {' '.join(self.missed)}" if self.missed else 'RESULT PASS', flush=True)
        return 1 if self.missed else 0


def open_run(folder, prefix):
    info = json.loads((Path(folder) / f'{prefix}_info.json').read_text())
    count = int(info['buses'])
    run = load_run(folder, prefix, count)
    run['info'] = info
    run['count'] = count
    run['onset'] = int(info['onset']) - int(info['offset'])
    return run


def snr_of(run, samples, first):
    if 'carrier' not in run:
        raise ValueError('the run has no E1 signal')
    window = slice(first, run['count'])
    return post_correlation_snr(samples[window], run['input']['parts'][window].astype(np.int64),
                                run['chips'][window], run['carrier'][window])


def tone_frequency(phasor):
    steps = np.angle(phasor[1:] * np.conj(phasor[:-1])) * SAMPLE_RATE / (2.0 * math.pi)
    return np.append(steps, steps[-1:])


def frequency_distance(first, second):
    return np.abs((first - second + SAMPLE_RATE / 2) % SAMPLE_RATE - SAMPLE_RATE / 2)


def tone_detections(records, onset, phasors):
    """Samples from the onset until some section with DETECT has its zero on each tone.

    A section's zero is on the tone nearest to it when that tone is within
    TONE_MATCH_HZ, so a section that holds DETECT on another section's tone
    does not count for the tone that it has not found.
    """
    tones = [tone_frequency(phasor[onset:]) for phasor in phasors]
    found = [None] * len(tones)
    for section, (flag, key) in enumerate(((FLAG_DETECT1, 'freq'), (FLAG_DETECT2, 'freq2')), 1):
        zero = records[key][onset:].astype(np.float64) * SAMPLE_RATE / 65536.0
        detect = (records['flags'][onset:] & flag) != 0
        distances = np.array([frequency_distance(zero, tone) for tone in tones])
        nearest = distances.argmin(axis=0)
        for tone in range(len(tones)):
            seen = np.nonzero(detect & (nearest == tone) & (distances[tone] <= TONE_MATCH_HZ))[0]
            if seen.size and (found[tone] is None or seen[0] < found[tone][0]):
                found[tone] = (int(seen[0]), section)
    return found


def figure_tone(figures, runs):
    run = runs[0]
    onset = run['onset']
    phasors = [run[key] for key in ('tone0', 'tone1') if key in run]
    flags = run['bus_records']['flags']
    drift = run['info'].get('drift', 0.0)
    target_db = 25.0 if drift else 30.0
    before = int(np.count_nonzero(flags[:onset] & (FLAG_DETECT1 | FLAG_DETECT2)))
    print(f'samples before the onset with DETECT: {before}')
    for section, flag in enumerate((FLAG_DETECT1, FLAG_DETECT2)[:len(phasors)], 1):
        seen = np.nonzero(flags[onset:] & flag)[0]
        delay = seen[0] / SAMPLE_RATE * 1e3 if seen.size else math.inf
        figures.report(f'section{section}_detection', f'section {section} detection after the onset',
                       f'{delay:.3f}', '<= 1.000', delay <= 1.0, 'ms')
    for tone, found in enumerate(tone_detections(run['bus_records'], onset, phasors)):
        delay = found[0] / SAMPLE_RATE * 1e3 if found else math.inf
        print(f'tone {tone}: ' + (f'first found by section {found[1]}, {found[0]} samples after the onset'
                                  if found else 'never found'))
        figures.report(f'tone{tone}_detection', f'tone {tone} detection after the onset', f'{delay:.3f}',
                       '<= 1.000', delay <= 1.0, 'ms')
    first = onset + TONE_SETTLE
    if run['count'] - first < 16384:
        raise ValueError('the run is too short for the suppression window')
    window = slice(first, run['count'])
    zeros = float(np.mean(run['bus'][window] == 0))
    figures.report('bus_not_zero', 'bus samples that are not 0 in the suppression window',
                   f'{100.0 * (1.0 - zeros):.2f}', '>= 50', zeros <= 0.5, '%')
    if zeros > 0.5:
        return
    before = tone_to_noise(run['fe'][window], [phasor[window] for phasor in phasors])
    after = tone_to_noise(run['bus'][window], [phasor[window] for phasor in phasors])
    for tone, ((ratio_in, _), (ratio_out, floor_out)) in enumerate(zip(before, after)):
        bounded = ratio_out < floor_out
        suppression = 10.0 * math.log10(ratio_in / max(ratio_out, floor_out))
        print(f'tone {tone}: tone-to-noise {10 * math.log10(ratio_in):.2f} dB at the input, '
              + (f'below {10 * math.log10(floor_out):.2f} dB (the floor)' if bounded
                 else f'{10 * math.log10(ratio_out):.2f} dB') + ' at the bus')
        figures.report(f'tone{tone}_suppression', f'tone {tone} suppression',
                       ('at least ' if bounded else '') + f'{suppression:.2f}', f'>= {target_db:.1f}',
                       suppression >= target_db, 'dB')


def figure_snr(figures, runs):
    clean, tone = runs
    first = SNR_SETTLE
    seconds = (tone['count'] - first) / SAMPLE_RATE
    if seconds < 0.1 - 1e-9:
        raise ValueError(f'the SNR window is {seconds * 1e3:.1f} ms, under 100 ms')
    clean_snr = snr_of(clean, clean['bus'], first)
    tone_snr = snr_of(tone, tone['bus'], first)
    settings = decode_settings(tone['info']['settings'], DEFS)
    modelled, _ = float_model(tone['fe'], tone['input']['window'], settings)
    float_snr = snr_of(tone, modelled, first)
    print(f'SNR over {seconds * 1e3:.1f} ms: no tone {clean_snr:.2f} dB, tone {tone_snr:.2f} dB, '
          f'floating-point model on the tone run {float_snr:.2f} dB')
    if not all(math.isfinite(value) for value in (clean_snr, tone_snr, float_snr)):
        figures.report('snr_measured', 'SNR figures', 'not measured (no signal left in a scene)', 'finite SNRs',
                       False)
        return
    figures.report('snr_loss', 'SNR loss to the tone', f'{clean_snr - tone_snr:.2f}', '<= 2.00',
                   clean_snr - tone_snr <= 2.0, 'dB')
    figures.report('snr_model', 'SNR against the floating-point model', f'{tone_snr - float_snr:+.2f}',
                   'within 0.50', abs(tone_snr - float_snr) <= 0.5, 'dB')


def figure_forced(figures, runs):
    bypass, forced = runs
    first = SNR_SETTLE
    same = float(np.mean(bypass['input'][['raw_i', 'raw_q']] == forced['input'][['raw_i', 'raw_q']]))
    print(f'4-bit samples equal in the two scenes: {100.0 * same:.3f}% (generator offsets '
          f'{bypass["info"]["offset"]} and {forced["info"]["offset"]})')
    reference = snr_of(bypass, bypass['bus'], first)
    measured = snr_of(forced, forced['bus'], first)
    print(f'SNR of the bus with the blanker output {reference:.2f} dB, with section 1 forced on {measured:.2f} dB')
    figures.report('forced_loss', 'SNR loss of a forced section', f'{reference - measured:.3f}', '<= 0.300',
                   reference - measured <= 0.3, 'dB')


def ideal_zeroing(run):
    pulse = (run['input']['flags'] & FLAG_PULSE) != 0
    return np.where(pulse, 0.0, run['fe'])


def figure_pulse(figures, runs):
    clean, pulse = runs
    first = PULSE_SETTLE
    ideal = snr_of(pulse, ideal_zeroing(pulse), first)
    blanked = snr_of(pulse, pulse['bus'], first)
    reference = snr_of(clean, clean['bus'], first)
    pulses = (pulse['input']['flags'][first:] & FLAG_PULSE) != 0
    print(f'pulse samples {100.0 * np.mean(pulses):.2f}% of the window; SNR without pulses {reference:.2f} dB, '
          f'ideal zeroing {ideal:.2f} dB, bus {blanked:.2f} dB')
    figures.report('zeroing_loss', 'SNR against ideal zeroing', f'{ideal - blanked:.3f}', '<= 1.000',
                   ideal - blanked <= 1.0, 'dB')
    gain_clean = float(np.mean(clean['input']['gain'][first:]))
    gain_pulse = float(np.mean(pulse['input']['gain'][first:]))
    figures.report('agc_gain', 'AGC gain word against no pulses', f'{gain_pulse - gain_clean:+.2f}',
                   'within 1.00', abs(gain_pulse - gain_clean) <= 1.0, 'steps')


def figure_combined(figures, runs):
    clean, tone, pulse, both = runs
    first = SNR_SETTLE
    snr = {name: snr_of(run, run['bus'], first) for name, run in zip(('clean', 'tone', 'pulse', 'both'), runs)}
    loss_tone = snr['clean'] - snr['tone']
    loss_pulse = snr['clean'] - snr['pulse']
    loss_both = snr['clean'] - snr['both']
    print(f'SNR: clean {snr["clean"]:.2f}, tone {snr["tone"]:.2f}, pulses {snr["pulse"]:.2f}, '
          f'both {snr["both"]:.2f} dB; losses tone {loss_tone:.2f}, pulses {loss_pulse:.2f}, both {loss_both:.2f} dB')
    if not all(math.isfinite(value) for value in snr.values()):
        figures.report('snr_measured', 'combined loss', 'not measured (no signal left in a scene)', 'finite SNRs',
                       False)
        return
    figures.report('combined_loss', 'combined loss against the sum of the two',
                   f'{loss_both - loss_tone - loss_pulse:+.2f}', 'within 1.00',
                   abs(loss_both - loss_tone - loss_pulse) <= 1.0, 'dB')


FIGURES = {
    'tone': (figure_tone, 1),
    'snr': (figure_snr, 2),
    'forced': (figure_forced, 2),
    'pulse': (figure_pulse, 2),
    'combined': (figure_combined, 4),
}


def measure(args):
    figure, wanted = FIGURES[args.figure]
    prefixes = args.runs.split(',')
    figures = Figures()
    try:
        if len(prefixes) != wanted:
            raise ValueError(f'{args.figure} takes {wanted} runs, {len(prefixes)} given')
        runs = []
        for prefix in prefixes:
            runs.append(open_run(args.folder, prefix))
        figure(figures, runs)
    except (OSError, ValueError, KeyError) as error:
        print(f'figure {args.figure} not measured: {error}')
        print('RESULT ERROR')
        return 2
    if not figures.failed and args.clean:
        for prefix in prefixes:
            for path in Path(args.folder).glob(f'{prefix}_*.bin'):
                path.unlink()
    return figures.result()


# estimator check on synthetic unquantized samples

def synthetic_e1(rng, count, cn0_dbhz, sigma=2.5, doppler=1500.0):
    time = np.arange(count) / SAMPLE_RATE
    phase = 0.37 + CHIP_RATE * time
    chips = np.floor(phase).astype(np.int64)
    fraction = phase - chips
    chip_total = int(chips[-1] - chips[0]) + 1
    data = rng.integers(0, 2, chip_total)[chips - chips[0]]
    pilot = rng.integers(0, 2, chip_total)[chips - chips[0]]
    parts = ((fraction >= 0.5).astype(np.int64) | (((fraction * 12.0).astype(np.int64) & 1) << 1)
             | (data << 2) | (pilot << 3))
    carrier = np.exp(2j * np.pi * (doppler * time + 0.2))
    amplitude = math.sqrt(2.0 * sigma * sigma / SAMPLE_RATE * 10.0 ** (cn0_dbhz / 10.0))
    noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return amplitude * replica(parts) * carrier + noise, parts, chips, carrier


RECOMMENDED = {
    'BLANK_MODE': 1, 'THRESHOLD': 384, 'MULT': 120, 'MEAN_SHIFT': 12, 'PRE': 8, 'POST': 16,
    'OVL_SET': 96, 'OVL_CLEAR': 80, 'OVL_HOLD': 4, 'NOTCH_MODE': 3, 'GAIN_MODE': 2, 'GAIN_MANUAL': 256,
    'GAIN_THRESHOLD': 12, 'GAIN_WINDOW': 12, 'GAIN_TARGET': 256, 'GAIN_HYST': 32,
    'POLE': 8, 'AVG': 10, 'STEP_ACQ': 7, 'POLE_ACQ': 3, 'STEP_TRK': 15, 'NOTCH_HOLD': 55, 'NOTCH_SET': 80, 'NOTCH_CLEAR': 40,
}


def model_selftest(figures):
    """The floating-point model removes a +10 dB tone from 4-bit samples."""
    rng = np.random.default_rng(5)
    count = 200000
    onset = 20000
    index = np.arange(count)
    tone = np.where(index >= onset, np.exp(2j * np.pi * (-9.1e6 / SAMPLE_RATE * index + 0.1)), 0)
    analog = 2.0 * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) + 2.0 * math.sqrt(20.0) * tone
    quantized = np.clip(np.floor(analog.real + 0.5), -8, 7) + 1j * np.clip(np.floor(analog.imag + 0.5), -8, 7)
    modelled, _ = float_model(2.0 * quantized, np.zeros(count, dtype=np.uint8), RECOMMENDED)
    window = slice(onset + 60000, count)
    before = tone_to_noise(2.0 * quantized[window], [tone[window]])[0][0]
    after, floor = tone_to_noise(modelled[window], [tone[window]])[0]
    suppression = 10.0 * math.log10(before / max(after, floor))
    figures.report('model_suppression', 'floating-point model on a +10 dB tone at -9.1 MHz',
                   ('at least ' if after < floor else '') + f'{suppression:.1f}', '>= 30.0', suppression >= 30.0,
                   'dB')


def selftest(args):
    rng = np.random.default_rng(args.seed)
    count = int(round(args.seconds * SAMPLE_RATE))
    expected = args.cn0 + 10.0 * math.log10(count / SAMPLE_RATE)
    measured = []
    figures = Figures()
    for trial in range(args.trials):
        samples, parts, chips, carrier = synthetic_e1(rng, count, args.cn0)
        measured.append(post_correlation_snr(samples, parts, chips, carrier))
        print(f'trial {trial}: {measured[-1]:.3f} dB (expected {expected:.3f} dB)', flush=True)
        if trial == 0 and args.codes > 0:
            sampled, exact = random_code_noise(samples, parts, chips, carrier, args.codes, args.seed)
            limit = 4.0 / math.sqrt(args.codes)
            figures.report('random_code_noise', f'noise from {args.codes} random codes over the exact mean',
                           f'{sampled / exact:.4f}', f'1 +/- {limit:.4f}', abs(sampled / exact - 1.0) <= limit)
    mean = float(np.mean(measured))
    spread = float(np.std(measured, ddof=1)) if len(measured) > 1 else math.nan
    print(f'mean {mean:.3f} dB, standard deviation {spread:.3f} dB, bias {mean - expected:+.3f} dB')
    # one 100 ms trial at 45 dB-Hz spreads by about 0.12 dB
    allowed = 3.0 * (spread if len(measured) > 1 else 0.15) / math.sqrt(len(measured)) + 0.02
    figures.report('estimator_bias', f'bias of the SNR estimate over {len(measured)} trials',
                   f'{mean - expected:+.3f}', f'within {allowed:.3f}', abs(mean - expected) <= allowed, 'dB')
    if args.model:
        model_selftest(figures)
    return figures.result()


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest='command', required=True)
    check = commands.add_parser('selftest', help='the SNR estimator on synthetic samples')
    check.add_argument('--trials', type=int, default=8)
    check.add_argument('--seconds', type=float, default=0.1)
    check.add_argument('--cn0', type=float, default=45.0)
    check.add_argument('--codes', type=int, default=1024)
    check.add_argument('--seed', type=int, default=1)
    check.add_argument('--model', action='store_true', help='also check the floating-point model on a tone')
    check.set_defaults(handler=selftest)
    figure = commands.add_parser('measure', help='a figure from the files of a bench run')
    figure.add_argument('--figure', choices=sorted(FIGURES), required=True)
    figure.add_argument('--runs', required=True, help='comma-separated run prefixes')
    figure.add_argument('--folder', default='.')
    figure.add_argument('--clean', action='store_true', help='remove the sample files after a pass')
    figure.set_defaults(handler=measure)
    args = parser.parse_args()
    return args.handler(args)


if __name__ == '__main__':
    sys.exit(main())
