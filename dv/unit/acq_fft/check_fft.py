#!/usr/bin/env python3
"""Check the acquisition FFT against NumPy.

Builds the testbench with Verilator, streams frames of known content through
dm_acq_fft with the CORDIC-filled twiddle tables, and compares every output
with numpy.fft scaled by the design's gain of 1/sqrt(N).  Exit status 1 on any
frame outside the tolerance.
"""
import argparse
import subprocess
import sys
from pathlib import Path

import numpy as np

RMS_LIMIT = 2.0
PEAK_LIMIT = 12.0
FULL_SCALE = 32767


def bitrev(value, bits):
    return int(format(value, f'0{bits}b')[::-1], 2)


def frames(points, rng):
    n = np.arange(points)
    items = []
    noise = rng.normal(0, 2000, points) + 1j * rng.normal(0, 2000, points)
    items.append((noise, False))
    items.append((100 * np.exp(2j * np.pi * 37.3 * n / points), False))
    impulse = np.zeros(points, complex)
    impulse[5] = 20000 - 7000j
    items.append((impulse, False))
    items.append((rng.normal(0, 2000, points) + 1j * rng.normal(0, 2000, points), True))
    items.append((rng.choice([-3584.0, 3584.0], points) + 0j, False))
    items.append((200 * np.ones(points) + 0j, True))
    return items


def to_word(value):
    re = int(value.real) & 0xffff
    im = int(value.imag) & 0xffff
    return f'{(re << 16) | im:08x}'


def signed16(word):
    return word - 0x10000 if word & 0x8000 else word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--points', type=int, default=4096)
    parser.add_argument('--build', default='build/acq/fft')
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args()

    root = Path(__file__).resolve().parents[3]
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    items = frames(args.points, rng)
    quantized = [(np.round(x.real) + 1j * np.round(x.imag), inverse) for x, inverse in items]

    (build / 'in.hex').write_text(
        '\n'.join(to_word(v) for x, _ in quantized for v in x) + '\n')
    (build / 'flags.hex').write_text(
        '\n'.join('1' if inverse else '0' for _, inverse in quantized) + '\n')

    sources = ['dm_acq_fft.v', 'dm_acq_fft_bf.v', 'dm_acq_fft_twiddle.v', 'dm_acq_delay.v',
               'dm_acq_twiddle.v', 'dm_acq_twiddle_rom.v', 'dm_ram_sp.v', 'dm_ram_model.v']
    command = ['verilator', '--binary', '--timing', '-Wno-fatal', '-Wno-lint', '-Wno-style',
               '--top-module', 'tb_acq_fft', f'-GPOINTS={args.points}', f'-GFRAMES={len(items)}',
               '--Mdir', str(build / 'obj'), '-o', 'tb', '-I' + str(root / 'rtl'),
               str(root / 'dv/unit/acq_fft/tb_acq_fft.sv')] + [str(root / 'rtl' / s) for s in sources]
    subprocess.run(command, check=True, stdout=subprocess.DEVNULL)
    subprocess.run([str(build / 'obj' / 'tb'), f'+in={build / "in.hex"}',
                    f'+out={build / "out.hex"}', f'+flags={build / "flags.hex"}'], check=True)

    words = [int(line, 16) for line in (build / 'out.hex').read_text().split()
             if not line.startswith('//')]
    bits = args.points.bit_length() - 1
    failures = 0
    for number, (x, inverse) in enumerate(quantized):
        source = np.conj(x) if inverse else x
        expected = np.fft.fft(source) / np.sqrt(args.points)
        got = np.zeros(args.points, complex)
        for position in range(args.points):
            word = words[number * args.points + position]
            got[bitrev(position, bits)] = signed16(word >> 16) + 1j * signed16(word & 0xffff)
        error = np.concatenate([(got - expected).real, (got - expected).imag])
        rms = float(np.sqrt(np.mean(error ** 2)))
        peak = float(np.max(np.abs(error)))
        clipped = int(np.sum(np.abs(expected.real) > FULL_SCALE) + np.sum(np.abs(expected.imag) > FULL_SCALE))
        verdict = 'pass' if rms <= RMS_LIMIT and peak <= PEAK_LIMIT and clipped == 0 else 'FAIL'
        failures += verdict == 'FAIL'
        kind = 'inverse' if inverse else 'forward'
        print(f'frame {number} {kind}: rms error {rms:.3f} LSB, largest {peak:.1f} LSB, '
              f'expected peak {np.max(np.abs(expected)):.0f}: {verdict}')
    print(f'{len(quantized) - failures} passed, {failures} failed')
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
