#!/usr/bin/env python3
"""Floating-point acquisition map of a dm_acq snapshot, in profile units.

The resampler and the six-bit snapshot are exact integer rules and are
reproduced as such. The transforms follow the radix-2^2 pipeline with its
16-bit clipping, which the spectrum of a repeated 1,023-chip code reaches,
but without any rounding.

Probed cells are also evaluated directly in time, as the circular correlation
y(tau) and, with --flip, the sign-change correlation z(tau) summed over the
samples before and after the epoch, which shares no step with the half-bin
rotation of the map. The script fails when the two differ at any probed cell
or at the map's own peak and second peak by more than AGREEMENT of the value.
When any transform of the map clips, the direct values are given as -1 and
the count of clipped components is printed instead.
"""

import argparse
import functools
import sys

import numpy as np

RATE = 312749975
LIMIT = 32767.0
WORD_BASE_SHORT = 12800
AGREEMENT = 1e-6


def code_chips(memory, slot):
    if slot < 100:
        length, base = 4092, 128 * slot
    else:
        length, base = 1023, WORD_BASE_SHORT + 32 * (slot - 100)
    chip = np.arange(length)
    bits = (memory[base + chip // 32] >> (chip % 32)) & 1
    return np.where(bits == 1, -1, 1)


def interval(inputs):
    return (np.arange(inputs, dtype=np.int64) * RATE) >> 32


def snapshot(pairs, points):
    total = interval(len(pairs))
    out = []
    for component in (pairs[:, 0], pairs[:, 1]):
        sums = np.bincount(total, weights=component, minlength=points)[:points].astype(np.int64)
        halves = np.where(sums >= 0, (sums + 2) >> 2, (sums + 1) >> 2)
        out.append(np.clip(halves, -31, 31))
    return out[0] + 1j * out[1]


def replica(chips, points, inputs, bpsk):
    j = np.arange(inputs, dtype=np.int64)
    half = (341 * j) // 9375
    value = chips[(half // 2) % len(chips)].astype(np.float64)
    if not bpsk:
        value = value * np.where(half % 2 == 1, -1.0, 1.0)
    return np.bincount(interval(inputs), weights=value, minlength=points)[:points]


clipped = [0]


def clip(value):
    clipped[0] += np.count_nonzero(np.abs(value.real) > LIMIT) + np.count_nonzero(np.abs(value.imag) > LIMIT)
    return np.clip(value.real, -LIMIT, LIMIT) + 1j * np.clip(value.imag, -LIMIT, LIMIT)


@functools.lru_cache(maxsize=None)
def twiddles(span):
    position = np.arange(span // 4)
    return [np.exp(-2j * np.pi * position * exponent / span) for exponent in (0, 2, 1, 3)]


@functools.lru_cache(maxsize=None)
def bit_reversal(points):
    bits = points.bit_length() - 1
    order = np.zeros(points, dtype=np.int64)
    for bit in range(bits):
        order |= ((np.arange(points) >> bit) & 1) << (bits - 1 - bit)
    return order


def transform(samples):
    """Forward DFT / sqrt(N) in natural order through the clipping stage pairs."""
    points = len(samples)
    pairs = int(round(np.log2(points))) // 2
    data = samples.astype(np.complex128)
    for pair in range(pairs):
        span = points >> (2 * pair)
        half, quarter = span // 2, span // 4
        block = data.reshape(-1, span)
        upper = clip(block[:, :half] + block[:, half:])
        lower = clip(block[:, :half] - block[:, half:])
        lower[:, quarter:] *= -1j
        parts = []
        for part in (upper, lower):
            parts.append((part[:, :quarter] + part[:, quarter:]) / 2.0)
            parts.append((part[:, :quarter] - part[:, quarter:]) / 2.0)
        block = np.stack(parts, axis=1)
        if pair < pairs - 1:
            block = clip(block * np.stack(twiddles(span))[None, :, :])
        data = block.reshape(-1)
    natural = np.empty_like(data)
    natural[bit_reversal(points)] = data
    return natural


def correlations(x, r, tau):
    """y(tau) and z(tau) of one frame by their sums over the dwell."""
    points = len(x)
    scale = 128.0 * np.sqrt(points)
    shifted = np.roll(x, -tau)
    after = np.sum(shifted[:points - tau] * r[:points - tau])
    before = np.sum(shifted[points - tau:] * r[points - tau:])
    y = np.conj(after + before) / scale
    z = np.exp(1j * np.pi * tau / points) * np.conj(after - before) / scale
    return y, z


def direct_cell(args, dwell_samples, replicas, length, cell, m):
    """Map value of one cell, summed over codes and dwells, by direct correlation."""
    points = args.points
    n = np.arange(points)
    rate = (args.centre + m * 2 ** (31 - int(np.log2(points)))) % 2 ** 32
    value = 0.0
    for k in range(points // length):
        total = 0.0
        for r in replicas:
            for dwell, samples in enumerate(dwell_samples):
                x = samples * np.exp(-2j * np.pi * ((rate * n) % 2 ** 32) / 2.0 ** 32)
                tau = cell + k * length
                if points == 16384 and dwell % 2 == 1:
                    tau = (tau - points // 2) % points
                y, z = correlations(x, r, tau)
                power = abs(y) ** 2 / 8.0
                if args.flip:
                    power = max(power, abs(z) ** 2 / 8.0)
                total += power
        value = max(value, total)
    return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--samples', required=True)
    parser.add_argument('--memory', required=True)
    parser.add_argument('--points', type=int, required=True, choices=(4096, 16384))
    parser.add_argument('--dwells', type=int, required=True)
    parser.add_argument('--slot-a', type=int, required=True)
    parser.add_argument('--slot-b', type=int, default=0)
    parser.add_argument('--two-codes', type=int, default=0)
    parser.add_argument('--bpsk', type=int, default=0)
    parser.add_argument('--centre', type=int, required=True, help='signed, 2^-32 cycle per sample')
    parser.add_argument('--span', type=int, required=True)
    parser.add_argument('--flip', type=int, default=0, help='also the sign change at the code epoch')
    parser.add_argument('--probe', action='append', default=[])
    args = parser.parse_args()

    points = args.points
    inputs = 225000 if points == 16384 else 56250
    step = 2 ** (31 - int(np.log2(points)))
    memory = np.array([int(line, 16) for line in open(args.memory).read().split()], dtype=np.int64)
    raw = np.fromfile(args.samples, dtype=np.int8).astype(np.int64).reshape(args.dwells, inputs, 2)

    slots = [args.slot_a] + ([args.slot_b] if args.two_codes else [])
    codes = [code_chips(memory, slot) for slot in slots]
    if len({len(chips) for chips in codes}) != 1:
        sys.exit('codes of different lengths')
    folded = len(codes[0]) == 1023 and points == 16384
    length = 4096 if folded else points

    n = np.arange(points)
    # lane 1 turns the replica and the snapshot by half a bin more, which
    # reverses the sign of the samples before the epoch
    half_bin = np.exp(-1j * np.pi * n / points)
    replicas = [256.0 * replica(chips, points, inputs, args.bpsk) for chips in codes]
    codes = [(np.conj(transform(samples)), np.conj(transform(samples * half_bin))) for samples in replicas]
    dwell_samples = [snapshot(raw[dwell], points) * (2047.0 / 4.0) for dwell in range(args.dwells)]

    sets = []
    for rotation in (0, 1):
        phase = ((args.centre + rotation * step) * n / 2.0 ** 32) % 1.0
        sets.append([transform(samples * np.exp(-2j * np.pi * phase)) for samples in dwell_samples])

    def power(spectrum, code, shift):
        product = clip(np.roll(spectrum, -shift) * code / 2.0 ** 15)
        return np.abs(transform(np.conj(product))) ** 2 / 8.0

    grid = range(-args.span, args.span + 1)
    order = [m for m in grid if m % 2 == 0] + [m for m in grid if m % 2 != 0]
    maps = {}
    for m in order:
        parity = m % 2
        cells = np.zeros(points)
        for normal, turned in codes:
            for dwell in range(args.dwells):
                frame = power(sets[parity][dwell], normal, (m - parity) // 2)
                if args.flip:
                    frame = np.maximum(frame, power(sets[1 - parity][dwell], turned, (m + parity) // 2))
                if points == 16384 and dwell % 2 == 1:
                    frame = np.roll(frame, points // 2)
                cells += frame
        if folded:
            cells = cells.reshape(4, 4096).max(axis=0)
        maps[m] = cells

    profile = np.full(length, -1.0)
    doppler = np.zeros(length, dtype=int)
    for m in order:
        better = maps[m] > profile
        profile[better] = maps[m][better]
        doppler[better] = m

    peak = int(np.argmax(profile))
    delay = np.arange(length)
    distance = np.minimum((delay - peak) % length, (peak - delay) % length)
    outside = np.where(distance > 4, profile, -1.0)
    second = int(np.argmax(outside))

    print(f'peak {profile[peak]:.6f} {peak} {doppler[peak]}')
    print(f'second {profile[second]:.6f} {second} {doppler[second]}')
    print(f'mean {profile.sum() / length:.6f}')
    plain = [replica(chips, points, inputs, args.bpsk) for chips in
             [code_chips(memory, slot) for slot in slots]]
    worst = 0.0
    cells = [(peak, int(doppler[peak])), (second, int(doppler[second]))]
    for probe in args.probe:
        probe_delay, probe_m = (int(field) for field in probe.split(','))
        value = maps[probe_m][probe_delay] if probe_m in maps and 0 <= probe_delay < length else -1.0
        print(f'probe {probe_delay} {probe_m} {value:.6f}')
        if value >= 0.0 and not clipped[0]:
            cells.append((probe_delay, probe_m))
            direct = direct_cell(args, dwell_samples, plain, length, probe_delay, probe_m)
            print(f'direct {probe_delay} {probe_m} {direct:.6f}')
        else:
            print(f'direct {probe_delay} {probe_m} -1.0')
    if clipped[0]:
        # the pipeline's clipping has no place in the direct sums
        print(f'clipped {clipped[0]}')
        cells = []
    for cell, m in cells:
        direct = direct_cell(args, dwell_samples, plain, length, cell, m)
        difference = abs(maps[m][cell] - direct) / max(direct, 1.0)
        if difference > worst:
            worst, where = difference, (cell, m, maps[m][cell], direct)
    if worst > AGREEMENT:
        sys.exit(f'map and direct correlation differ by {worst:.3g} of the value at delay {where[0]}, m {where[1]}: '
                 f'{where[2]:.3f} and {where[3]:.3f}')


if __name__ == '__main__':
    main()
